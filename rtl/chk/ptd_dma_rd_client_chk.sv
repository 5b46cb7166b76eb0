// =============================================================================
// ptd_dma_rd_client_chk.sv : read client credits and buffer invariants
// =============================================================================

module ptd_dma_rd_client_chk #(
    parameter int unsigned BUF_BEATS = 32,
    parameter int unsigned FREE_W    = 6,
    parameter int unsigned OPEN_W    = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              busy_q,
    input logic              issue_valid,
    input logic              issue_grant,
    input logic              beat_valid,
    input logic              buf_we,
    input logic              buf_re,
    input logic [FREE_W-1:0] free_q,
    input logic [FREE_W-1:0] fill_q,
    input logic [OPEN_W-1:0] open_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); grant_on_request :
  assert property (issue_grant |-> issue_valid)
  else $error("FAIL: read burst granted without a request");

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

  beat_expected :
  assert property (beat_valid |-> open_q != '0)
  else $error("FAIL: R beat for a client with no open burst");

  idle_clean :
  assert property (!busy_q |-> free_q == FREE_W'(BUF_BEATS) && fill_q == '0 && open_q == '0)
  else $error("FAIL: idle read client holds credits, rows or bursts");

endmodule

bind ptd_dma_rd_client ptd_dma_rd_client_chk #(
    .BUF_BEATS(BUF_BEATS),
    .FREE_W   (FREE_W),
    .OPEN_W   (OPEN_W)
) u_rd_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy_q     (busy_q),
    .issue_valid(issue_valid),
    .issue_grant(issue_grant),
    .beat_valid (beat_valid),
    .buf_we     (buf_we),
    .buf_re     (buf_re),
    .free_q     (free_q),
    .fill_q     (fill_q),
    .open_q     (open_q)
);
