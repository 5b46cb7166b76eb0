// =============================================================================
// ptd_qpp_tb_pkg.sv : QPP coefficients and bank map for unit benches
// =============================================================================

package ptd_qpp_tb_pkg;

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  // ===========================================================================
  // QPP interleaver
  // ===========================================================================
  function automatic int gcd(input int a, input int b);
    while (b != 0) begin
      int r;
      r = a % b;
      a = b;
      b = r;
    end
    return a;
  endfunction

  // Product of the distinct primes of n
  function automatic int radical(input int n);
    int r;
    r = 1;
    for (int p = 2; p * p <= n; p++) begin
      if (n % p == 0) begin
        r *= p;
        while (n % p == 0) n /= p;
      end
    end
    if (n > 1) r *= n;
    return r;
  endfunction

  function automatic int qpp(input int k, input int f1, input int f2, input int j);
    longint value;
    value = (longint'(f1) * j + longint'(f2) * j * j) % longint'(k);
    return int'(value);
  endfunction

  // f1 is prime to K and f2 a multiple of the radical of K, so the
  // polynomial is a permutation. One draw in eight takes f2 = 0.
  function automatic void draw_qpp(input int k, output int f1, output int f2);
    int step;
    step = radical(k);
    do f1 = rand_range(1, k - 1); while (gcd(f1, k) != 1);
    f2 = ($urandom % 8 == 0) ? 0 : step * rand_range(0, k / step - 1);
  endfunction

  function automatic int legal_windows(input int k);
    int windows;
    do windows = 1 << rand_range(0, 3); while ((k / windows) % 2 != 0 || k % windows != 0);
    return windows;
  endfunction

  // ===========================================================================
  // Bank map of the plan, written with divisions
  // ===========================================================================
  typedef struct packed {
    int subbank;
    int row;
  } place_t;

  function automatic place_t bank_place(input int a, input int k, input int windows);
    place_t place;
    int     steps;
    int     rows;
    int     window;
    int     pair;
    steps         = k / windows;
    rows          = (k + 15) / 16;
    window        = a / steps;
    pair          = (a - window * steps) / 2;
    place.subbank = 2 * (window * (8 / windows) + pair / rows) + a % 2;
    place.row     = pair % rows;
    return place;
  endfunction

  function automatic int subbank_of(input int a, input int k, input int windows);
    return bank_place(a, k, windows).subbank;
  endfunction

  function automatic int row_of(input int a, input int k, input int windows);
    return bank_place(a, k, windows).row;
  endfunction

endpackage
