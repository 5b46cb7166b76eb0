// =============================================================================
// ptd_derm_bytes_flat.sv : de-rate-matcher byte window, for layout
// =============================================================================

// One window stands for the input and HARQ windows of ptd_derm, which are
// built alike
module ptd_derm_bytes_flat
  import ptd_pkg::*;
#(
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned COUNT_W = $clog2(SLOTS * BEAT_BYTES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                 in_valid,
    output logic                 in_ready,
    input  beat_t                in_data,
    input  logic  [BEAT_OFS_W:0] in_bytes,

    output beat_t                window,
    output logic  [ COUNT_W-1:0] avail,
    input  logic  [BEAT_OFS_W:0] consume
);

  ptd_derm_bytes #(
      .SLOTS(SLOTS)
  ) u_bytes (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data (in_data),
      .in_bytes(in_bytes),
      .window  (window),
      .avail   (avail),
      .consume (consume)
  );

endmodule
