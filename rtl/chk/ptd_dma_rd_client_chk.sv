// =============================================================================
// ptd_dma_rd_client_chk.sv : read client credits, beats and buffer invariants
// =============================================================================

module ptd_dma_rd_client_chk #(
    parameter int unsigned BUF_BEATS = 32,
    parameter int unsigned FREE_W    = 6,
    parameter int unsigned USED_W    = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [USED_W-1:0] used,
    input logic              beat_valid,
    input logic              tag_empty,
    input logic              store_valid,
    input logic              end_valid_q,
    input logic              end_keep_q,
    input logic              buf_we,
    input logic              buf_re,
    input logic [FREE_W-1:0] free_q,
    input logic [FREE_W-1:0] fill_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Beats
  // ===========================================================================
  beat_expected :
  assert property (beat_valid |-> !tag_empty)
  else $error("FAIL: R beat for a client with no open burst");

  // The engine's store stage and the client's own beat pipeline agree
  store_in_step :
  assert property (store_valid == (end_valid_q && end_keep_q))
  else $error("FAIL: stored beat out of step with the client pipeline");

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
  assert property (used == '0 |-> free_q == FREE_W'(BUF_BEATS) && fill_q == '0 && tag_empty)
  else $error("FAIL: idle read client holds credits, rows or bursts");

endmodule

bind ptd_dma_rd_client ptd_dma_rd_client_chk #(
    .BUF_BEATS(BUF_BEATS),
    .FREE_W   (FREE_W),
    .USED_W   (USED_W)
) u_rd_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .used       (used),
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
