// =============================================================================
// ptd_cov_iter.sv : reset in each state of the iteration control
// =============================================================================

module ptd_cov_iter (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state
);

  // The power-on reset starts from a random state, so only a reset after the
  // block has run counts
  bit   ran;
  logic reset_now;

  initial ran = 1'b0;

  always @(posedge clk) if (rst_n) ran <= 1'b1;

  assign reset_now = ran && !rst_n;

  c_reset_idle :
  cover property (@(posedge clk) reset_now && state == 3'd0);
  c_reset_start :
  cover property (@(posedge clk) reset_now && state == 3'd1);
  c_reset_run :
  cover property (@(posedge clk) reset_now && state == 3'd2);
  c_reset_drain :
  cover property (@(posedge clk) reset_now && state == 3'd3);
  c_reset_check :
  cover property (@(posedge clk) reset_now && state == 3'd4);
  c_reset_finish :
  cover property (@(posedge clk) reset_now && state == 3'd5);

endmodule
