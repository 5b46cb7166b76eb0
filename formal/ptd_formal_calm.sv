// =============================================================================
// ptd_formal_calm.sv : reset and cooperative phase of a harness
// =============================================================================

// Reset is held for the first three cycles. With LIVE set, the cooperative
// phase starts when quiet is first seen, or CALM_BY cycles after reset at the
// latest, and calm_cycles counts its cycles up to 255.
module ptd_formal_calm #(
    parameter bit          LIVE    = 1'b0,
    parameter int unsigned CALM_BY = 255
) (
    input  logic       clk,
    input  logic       quiet,
    output logic       rst_n,
    output logic       calm,
    output logic [7:0] calm_cycles
);

  logic [1:0] reset_count = '0;
  logic [7:0] free_cycles = '0;
  logic       calm_seen = 1'b0;
  logic [7:0] calm_count = '0;

  assign rst_n       = reset_count == 2'd3;
  assign calm        = calm_seen;
  assign calm_cycles = calm_count;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
    if (LIVE && rst_n && !calm_seen) free_cycles <= free_cycles + 1'b1;
    if (LIVE && rst_n && (quiet || free_cycles == 8'(CALM_BY))) calm_seen <= 1'b1;
    if (calm_seen && calm_count != '1) calm_count <= calm_count + 1'b1;
  end

endmodule
