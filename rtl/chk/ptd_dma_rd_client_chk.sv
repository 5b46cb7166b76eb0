// =============================================================================
// ptd_dma_rd_client_chk.sv : read client credits, slots and buffer invariants
// =============================================================================

module ptd_dma_rd_client_chk #(
    parameter int unsigned BUF_BEATS = 32,
    parameter int unsigned SLOTS     = 4,
    parameter int unsigned FREE_W    = 6,
    parameter int unsigned USED_W    = 3,
    parameter int unsigned BURST_W   = 6,
    parameter int unsigned PAGE_W    = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ USED_W-1:0] used_q,
    input logic [ USED_W-1:0] to_load_q,
    input logic               issue_valid,
    input logic               issue_grant,
    input logic               iss_failed,
    input logic               iss_error,
    input logic [BURST_W-1:0] burst_q,
    input logic               last_q,
    input logic [ PAGE_W-1:0] page_beat,
    input logic               beat_valid,
    input logic               tag_empty,
    input logic               store_valid,
    input logic               end_valid_q,
    input logic               end_keep_q,
    input logic               buf_we,
    input logic               buf_re,
    input logic [ FREE_W-1:0] free_q,
    input logic [ FREE_W-1:0] fill_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Bursts
  // ===========================================================================
  grant_on_request :
  assert property (issue_grant |-> issue_valid && !iss_failed)
  else $error("FAIL: read burst granted without a request or for a failed transfer");

  // The error beat of the transfer being issued stops it in the same cycle
  no_grant_on_error :
  assert property (iss_error |-> !issue_grant)
  else $error("FAIL: read burst granted in the cycle of its transfer's error beat");

  beat_expected :
  assert property (beat_valid |-> !tag_empty)
  else $error("FAIL: R beat for a client with no open burst");

  // The engine's store stage and the client's own beat pipeline agree
  store_in_step :
  assert property (store_valid == (end_valid_q && end_keep_q))
  else $error("FAIL: stored beat out of step with the client pipeline");

  // A burst is short only at the end of its transfer or of a 4 KiB page
  burst_split :
  assert property (issue_grant |-> burst_q == BURST_W'(32) || last_q
      || (PAGE_W + 1)'(page_beat) + (PAGE_W + 1)'(burst_q) == (PAGE_W + 1)'(1 << PAGE_W))
  else $error("FAIL: burst of %0d beats ends inside a page and a transfer", burst_q);

  // ===========================================================================
  // Slots
  // ===========================================================================
  slots_in_range :
  assert property (used_q <= USED_W'(SLOTS) && to_load_q <= used_q)
  else $error("FAIL: %0d slots used, %0d waiting to issue", used_q, to_load_q);

  // ===========================================================================
  // Buffer
  // ===========================================================================
  // Rows in the buffer are always covered by reserved credits
  credit_cover :
  assert property ((FREE_W + 1)'(free_q) + (FREE_W + 1)'(fill_q) <= (FREE_W + 1)'(BUF_BEATS))
  else $error("FAIL: read buffer holds %0d rows with %0d credits free", fill_q, free_q);

  no_overflow :
  assert property (buf_we |-> fill_q < FREE_W'(BUF_BEATS))
  else $error("FAIL: read buffer overflow");

  no_underflow :
  assert property (buf_re |-> fill_q != '0)
  else $error("FAIL: read buffer underflow");

  idle_clean :
  assert property (used_q == '0 |-> free_q == FREE_W'(BUF_BEATS) && fill_q == '0 && tag_empty)
  else $error("FAIL: idle read client holds credits, rows or bursts");

endmodule

bind ptd_dma_rd_client ptd_dma_rd_client_chk #(
    .BUF_BEATS(BUF_BEATS),
    .SLOTS    (SLOTS),
    .FREE_W   (FREE_W),
    .USED_W   (USED_W),
    .BURST_W  (BURST_W),
    .PAGE_W   (ptd_pkg::DMA_PAGE_W)
) u_rd_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .used_q     (used),
    .to_load_q  (u_burst.to_load_q),
    .issue_valid(issue_valid),
    .issue_grant(issue_grant),
    .iss_failed (iss_failed),
    .iss_error  (iss_valid && beat_valid && beat_resp[1] && tag_slot == iss_slot),
    .burst_q    (issue_beats),
    .last_q     (issue_last),
    .page_beat  (u_burst.next_beat_q[ptd_pkg::DMA_PAGE_W-1:0]),
    .beat_valid (beat_valid),
    .tag_empty  (tag_empty),
    .store_valid(store_valid),
    .end_valid_q(end_valid_q),
    .end_keep_q (end_keep_q),
    .buf_we     (buf_we),
    .buf_re     (buf_re),
    .free_q     (free_q),
    .fill_q     (fill_q)
);
