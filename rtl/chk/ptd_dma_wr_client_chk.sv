// =============================================================================
// ptd_dma_wr_client_chk.sv : write client buffer, slot and burst invariants
// =============================================================================

module ptd_dma_wr_client_chk #(
    parameter int unsigned BUF_BEATS = 64,
    parameter int unsigned FILL_W    = 7,
    parameter int unsigned USED_W    = 3,
    parameter int unsigned XFER_W    = 12,
    parameter int unsigned BURST_W   = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ USED_W-1:0] used,
    input logic [ USED_W-1:0] in_open_q,
    input logic               issue_grant,
    input logic [ XFER_W-1:0] avail,
    input logic [ XFER_W-1:0] beats_sent_q,
    input logic [BURST_W-1:0] burst_q,
    input logic               skip,
    input logic [ XFER_W-1:0] skip_rows,
    input logic               resp_valid,
    input logic               resp_unwritten,
    input logic               flush,
    input logic               tag_empty,
    input logic               data_ready,
    input logic               buf_we,
    input logic               buf_re,
    input logic [ FILL_W-1:0] fill_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Bursts
  // ===========================================================================
  data_buffered :
  assert property (issue_grant |-> avail >= beats_sent_q + XFER_W'(burst_q))
  else $error("FAIL: write burst of %0d beats with %0d of %0d ready", burst_q, avail, beats_sent_q);

  resp_expected :
  assert property (resp_valid |-> !tag_empty)
  else $error("FAIL: B response for a client with no open burst");

  // A dropped burst closes while its client is still stopped
  unwritten_in_stop :
  assert property (resp_unwritten |-> resp_valid && flush && !tag_empty)
  else $error("FAIL: unwritten close outside a stop");

  // A skip happens only when no burst of the client reads the buffer
  skip_alone :
  assert property (skip |-> !buf_re && XFER_W'(fill_q) >= skip_rows)
  else $error("FAIL: skip of %0d rows with %0d buffered or a read in progress", skip_rows, fill_q);

  // ===========================================================================
  // Slots
  // ===========================================================================
  intake_in_range :
  assert property (in_open_q <= used)
  else $error("FAIL: %0d slots taking data with %0d used", in_open_q, used);

  ready_for_slot :
  assert property (data_ready |-> in_open_q != '0)
  else $error("FAIL: write data ready with no transfer taking data");

  // ===========================================================================
  // Buffer
  // ===========================================================================
  no_overflow :
  assert property (buf_we |-> fill_q < FILL_W'(BUF_BEATS))
  else $error("FAIL: write buffer overflow");

  no_underflow :
  assert property (buf_re |-> fill_q != '0)
  else $error("FAIL: write buffer underflow");

  idle_clean :
  assert property (used == '0 |-> fill_q == '0 && tag_empty)
  else $error("FAIL: idle write client holds rows or bursts");

endmodule

bind ptd_dma_wr_client ptd_dma_wr_client_chk #(
    .BUF_BEATS(BUF_BEATS),
    .FILL_W   (FILL_W),
    .USED_W   (USED_W),
    .XFER_W   (XFER_W),
    .BURST_W  (BURST_W)
) u_wr_client_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .used          (used),
    .in_open_q     (in_open_q),
    .issue_grant   (issue_grant),
    .avail         (avail),
    .beats_sent_q  (beats_sent_q),
    .burst_q       (issue_beats),
    .skip          (skip),
    .skip_rows     (skip_rows),
    .resp_valid    (resp_valid),
    .resp_unwritten(resp_unwritten),
    .flush         (flush),
    .tag_empty     (tag_empty),
    .data_ready    (data_ready),
    .buf_we        (buf_we),
    .buf_re        (buf_re),
    .fill_q        (fill_q)
);
