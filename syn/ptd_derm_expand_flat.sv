// =============================================================================
// ptd_derm_expand_flat.sv : de-rate-matcher expansion, for layout
// =============================================================================

module ptd_derm_expand_flat
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
#(
    parameter int unsigned IN_COUNT_W   = $clog2(4 * BEAT_BYTES) + 1,
    parameter int unsigned HARQ_COUNT_W = $clog2(4 * BEAT_BYTES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    // Job settings
    input logic        [      E_W-1:0] e,
    input logic        [PATTERN_W-1:0] pattern,
    input logic signed [          2:0] in_shift,
    input logic                        combine,
    input logic        [          2:0] two_m,

    // Walk
    input  logic   chunk_valid,
    output logic   chunk_ready,
    input  chunk_t chunk,

    // Byte windows
    input  beat_t                    in_window,
    input  logic  [  IN_COUNT_W-1:0] in_avail,
    output logic  [    BEAT_OFS_W:0] in_consume,
    input  beat_t                    harq_window,
    input  logic  [HARQ_COUNT_W-1:0] harq_avail,
    output logic  [    BEAT_OFS_W:0] harq_consume,

    // Row FIFO
    input  logic             row_room,
    output logic       [1:0] row_push,
    output row_entry_t [1:0] row_entry,

    // Status
    output logic  r_done,
    output logic  idle,
    output tail_t tail
);

  ptd_derm_expand #(
      .IN_COUNT_W  (IN_COUNT_W),
      .HARQ_COUNT_W(HARQ_COUNT_W)
  ) u_expand (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .e           (e),
      .pattern     (pattern),
      .in_shift    (in_shift),
      .combine     (combine),
      .two_m       (two_m),
      .chunk_valid (chunk_valid),
      .chunk_ready (chunk_ready),
      .chunk       (chunk),
      .in_window   (in_window),
      .in_avail    (in_avail),
      .in_consume  (in_consume),
      .harq_window (harq_window),
      .harq_avail  (harq_avail),
      .harq_consume(harq_consume),
      .row_room    (row_room),
      .row_push    (row_push),
      .row_entry   (row_entry),
      .r_done      (r_done),
      .idle        (idle),
      .tail        (tail)
  );

endmodule
