// =============================================================================
// ptd_cov_check.sv : cover points of the descriptor checks
// =============================================================================

module ptd_cov_check (
    input logic clk,
    input logic rst_n,

    // descriptor in
    input logic       in_valid,
    input logic       in_ready,
    input logic [3:0] in_windows,
    input logic       in_ring,

    // checked job out
    input logic       out_valid,
    input logic       out_ready,
    input logic [7:0] out_status,
    input logic [3:0] out_windows
);

  logic held_auto;
  logic held_decode;

  // One descriptor is checked at a time
  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      held_auto   <= in_windows == 4'd0;
      held_decode <= !in_ring;
    end
  end

  logic auto_ok;

  assign auto_ok = rst_n && out_valid && out_ready && held_auto && held_decode &&
                   out_status == 8'd0;

  c_auto_windows_8 :
  cover property (@(posedge clk) auto_ok && out_windows == 4'd8);
  c_auto_windows_4 :
  cover property (@(posedge clk) auto_ok && out_windows == 4'd4);

endmodule
