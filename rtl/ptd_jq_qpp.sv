// =============================================================================
// ptd_jq_qpp.sv : serial QPP permutation test
// =============================================================================

// Passes when gcd(f1, k) = 1 and k divides f2^12. The operands must already
// satisfy f1 < k and f2 < k, and k must be nonzero.
module ptd_jq_qpp
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic start,
    input  k_t   k,
    input  k_t   f1,
    input  k_t   f2,
    output logic done,
    output logic pass
);

  localparam int unsigned DIGITS = (K_W + 1) / 2;
  localparam int unsigned Y_W = 2 * DIGITS;
  localparam int unsigned SUM_W = K_W + 4;
  localparam int unsigned DIGIT_W = $clog2(DIGITS);
  localparam int unsigned MULTIPLES = 6;

  // f2^12 as ((f2^2 * f2)^2)^2
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned STEP_W = $clog2(PRODUCTS);

  // ===========================================================================
  // Binary GCD
  // ===========================================================================
  // Both odd: the difference is even and is halved in the same step. An
  // operand with two low zero bits loses both at once.
  k_t   gcd_a;
  k_t   gcd_b;
  logic gcd_busy;
  logic gcd_one;
  logic gcd_a_ge;
  k_t   gcd_diff;

  assign gcd_a_ge = gcd_a >= gcd_b;
  assign gcd_diff = gcd_a_ge ? gcd_a - gcd_b : gcd_b - gcd_a;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gcd_busy <= 1'b0;
      gcd_one  <= 1'b0;
    end else if (start) begin
      gcd_busy <= 1'b1;
      gcd_one  <= 1'b0;
    end else if (gcd_busy) begin
      if (gcd_a == '0 || gcd_b == '0) begin
        gcd_busy <= 1'b0;
        gcd_one  <= (gcd_a | gcd_b) == K_W'(1);
      end else if (!gcd_a[0] && !gcd_b[0]) begin
        gcd_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gcd_a <= f1;
      gcd_b <= k;
    end else if (gcd_busy) begin
      if (!gcd_a[0]) begin
        gcd_a <= gcd_a[1] ? gcd_a >> 1 : gcd_a >> 2;
      end else if (!gcd_b[0]) begin
        gcd_b <= gcd_b[1] ? gcd_b >> 1 : gcd_b >> 2;
      end else if (gcd_a_ge) begin
        gcd_a <= gcd_diff >> 1;
      end else begin
        gcd_b <= gcd_diff >> 1;
      end
    end
  end

  // ===========================================================================
  // Modular power
  // ===========================================================================
  // Each product scans the multiplier two bits at a time, MSB first. The
  // running value stays below k, so 4 acc + 3 x < 7k and one of six multiples
  // of k is subtracted. The sum carries a sign bit above 7k, because sum - 6k
  // can fall below -2^15.
  typedef logic [SUM_W-1:0] sum_t;

  k_t                 mul_x;
  logic [    Y_W-1:0] mul_y;
  k_t                 acc;
  sum_t [MULTIPLES:1] k_times;
  logic [DIGIT_W-1:0] digits_left;
  logic [ STEP_W-1:0] step;
  logic               pow_busy;
  logic               pow_zero;

  logic [        1:0] digit;
  sum_t               sum;
  sum_t [MULTIPLES:1] reduced;
  k_t                 acc_next;

  assign digit = mul_y[Y_W-1-:2];

  always_comb begin
    sum = sum_t'({acc, 2'b00}) + (digit[1] ? sum_t'({mul_x, 1'b0}) : sum_t'(0)) +
        (digit[0] ? sum_t'(mul_x) : sum_t'(0));
    acc_next = K_W'(sum);
    for (int j = 1; j <= int'(MULTIPLES); j++) begin
      reduced[j] = sum - k_times[j];
      if (!reduced[j][SUM_W-1]) acc_next = K_W'(reduced[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pow_busy <= 1'b0;
      pow_zero <= 1'b0;
    end else if (start) begin
      pow_busy <= 1'b1;
      pow_zero <= 1'b0;
    end else if (pow_busy && digits_left == '0 && step == STEP_W'(PRODUCTS - 1)) begin
      pow_busy <= 1'b0;
      pow_zero <= acc_next == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int j = 1; j <= int'(MULTIPLES); j++) begin
        k_times[j] <= sum_t'(j) * sum_t'(k);
      end
      mul_x       <= f2;
      mul_y       <= Y_W'(f2);
      acc         <= '0;
      digits_left <= DIGIT_W'(DIGITS - 1);
      step        <= '0;
    end else if (pow_busy) begin
      if (digits_left != '0) begin
        acc         <= acc_next;
        mul_y       <= mul_y << 2;
        digits_left <= digits_left - 1'b1;
      end else begin
        // product done: f2^2 * f2, then square twice
        acc         <= '0;
        digits_left <= DIGIT_W'(DIGITS - 1);
        step        <= step + 1'b1;
        mul_x       <= acc_next;
        mul_y       <= Y_W'((step == '0) ? mul_x : acc_next);
      end
    end
  end

  assign done = !start && !gcd_busy && !pow_busy;
  assign pass = gcd_one && pow_zero;

endmodule
