// =============================================================================
// ptd_dma_wr_client_chk.sv : write client buffer and burst invariants
// =============================================================================

module ptd_dma_wr_client_chk #(
    parameter int unsigned BUF_BEATS = 64,
    parameter int unsigned FILL_W    = 7,
    parameter int unsigned AVAIL_W   = 7,
    parameter int unsigned BURST_W   = 6,
    parameter int unsigned OPEN_W    = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               busy_q,
    input logic               issue_valid,
    input logic               issue_grant,
    input logic               resp_valid,
    input logic               buf_we,
    input logic               buf_re,
    input logic               err_q,
    input logic [ FILL_W-1:0] fill_q,
    input logic [AVAIL_W-1:0] avail_q,
    input logic [BURST_W-1:0] burst_q,
    input logic [ OPEN_W-1:0] open_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); grant_on_request :
  assert property (issue_grant |-> issue_valid && !err_q)
  else $error("FAIL: write burst granted without a request");

  data_buffered :
  assert property (issue_grant |-> avail_q >= AVAIL_W'(burst_q))
  else $error("FAIL: write burst of %0d beats with %0d buffered", burst_q, avail_q);

  // Unissued memory beats never exceed the buffered rows plus the extra beat
  avail_bound :
  assert property (err_q || (AVAIL_W + 1)'(avail_q) <= (AVAIL_W + 1)'(fill_q) + 1'b1)
  else $error("FAIL: %0d write beats ready with %0d rows buffered", avail_q, fill_q);

  no_overflow :
  assert property (buf_we |-> fill_q < FILL_W'(BUF_BEATS))
  else $error("FAIL: write buffer overflow");

  no_underflow :
  assert property (buf_re |-> fill_q != '0)
  else $error("FAIL: write buffer underflow");

  resp_expected :
  assert property (resp_valid |-> open_q != '0)
  else $error("FAIL: B response for a client with no open burst");

  idle_clean :
  assert property (!busy_q |-> fill_q == '0 && open_q == '0)
  else $error("FAIL: idle write client holds rows or bursts");

endmodule

bind ptd_dma_wr_client ptd_dma_wr_client_chk #(
    .BUF_BEATS(BUF_BEATS),
    .FILL_W   (FILL_W),
    .AVAIL_W  (AVAIL_W),
    .BURST_W  (BURST_W),
    .OPEN_W   (OPEN_W)
) u_wr_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy_q     (busy_q),
    .issue_valid(issue_valid),
    .issue_grant(issue_grant),
    .resp_valid (resp_valid),
    .buf_we     (buf_we),
    .buf_re     (buf_re),
    .err_q      (err_q),
    .fill_q     (fill_q),
    .avail_q    (avail_q),
    .burst_q    (burst_q),
    .open_q     (open_q)
);
