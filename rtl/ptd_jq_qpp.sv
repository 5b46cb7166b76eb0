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

  localparam int unsigned SUM_W = K_W + 2;
  localparam int unsigned BIT_W = $clog2(K_W);

  // f2^12 as ((f2^2 * f2)^2)^2
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned STEP_W = $clog2(PRODUCTS);

  // ===========================================================================
  // Binary GCD
  // ===========================================================================
  k_t   gcd_a;
  k_t   gcd_b;
  logic gcd_busy;
  logic gcd_one;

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
        gcd_a <= gcd_a >> 1;
      end else if (!gcd_b[0]) begin
        gcd_b <= gcd_b >> 1;
      end else if (gcd_a >= gcd_b) begin
        gcd_a <= gcd_a - gcd_b;
      end else begin
        gcd_b <= gcd_b - gcd_a;
      end
    end
  end

  // ===========================================================================
  // Modular power
  // ===========================================================================
  // Each product scans the multiplier MSB first. The running value stays
  // below k, so 2 acc + x < 3k and at most two subtractions are needed.
  k_t                mul_x;
  k_t                mul_y;
  k_t                acc;
  k_t                k_reg;
  logic [ SUM_W-1:0] k_twice;
  logic [ BIT_W-1:0] bits_left;
  logic [STEP_W-1:0] step;
  logic              pow_busy;
  logic              pow_zero;

  logic [ SUM_W-1:0] sum;
  logic [ SUM_W-1:0] minus_k;
  logic [ SUM_W-1:0] minus_2k;
  k_t                acc_next;

  always_comb begin
    sum      = {acc, 1'b0} + (mul_y[K_W-1] ? SUM_W'(mul_x) : '0);
    minus_k  = sum - SUM_W'(k_reg);
    minus_2k = sum - k_twice;
    if (!minus_2k[SUM_W-1]) begin
      acc_next = K_W'(minus_2k);
    end else if (!minus_k[SUM_W-1]) begin
      acc_next = K_W'(minus_k);
    end else begin
      acc_next = K_W'(sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pow_busy <= 1'b0;
      pow_zero <= 1'b0;
    end else if (start) begin
      pow_busy <= 1'b1;
      pow_zero <= 1'b0;
    end else if (pow_busy && bits_left == '0 && step == STEP_W'(PRODUCTS - 1)) begin
      pow_busy <= 1'b0;
      pow_zero <= acc_next == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      k_reg     <= k;
      k_twice   <= {1'b0, k, 1'b0};
      mul_x     <= f2;
      mul_y     <= f2;
      acc       <= '0;
      bits_left <= BIT_W'(K_W - 1);
      step      <= '0;
    end else if (pow_busy) begin
      if (bits_left != '0) begin
        acc       <= acc_next;
        mul_y     <= mul_y << 1;
        bits_left <= bits_left - 1'b1;
      end else begin
        // product done: f2^2 * f2, then square twice
        acc       <= '0;
        bits_left <= BIT_W'(K_W - 1);
        step      <= step + 1'b1;
        mul_x     <= acc_next;
        mul_y     <= (step == '0) ? mul_x : acc_next;
      end
    end
  end

  assign done = !start && !gcd_busy && !pow_busy;
  assign pass = gcd_one && pow_zero;

endmodule
