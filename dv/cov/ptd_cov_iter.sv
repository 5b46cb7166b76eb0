// =============================================================================
// ptd_cov_iter.sv : reset in each state of the iteration control
// =============================================================================

module ptd_cov_iter #(
    parameter int unsigned STATES = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state
);

  // The power-on reset starts from a random state, so only a reset after the
  // block has run counts
  bit ran;

  initial ran = 1'b0;

  always @(posedge clk) if (rst_n) ran <= 1'b1;

  for (genvar s = 0; s < STATES; s++) begin : g_state
    c_reset_in_state: cover property (@(posedge clk) ran && !rst_n && state == 3'(s));
  end

endmodule
