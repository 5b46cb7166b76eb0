// =============================================================================
// ptd_dma_burst_gen_chk.sv : DMA client slot and burst issue invariants
// =============================================================================

module ptd_dma_burst_gen_chk #(
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned SLOT_W  = 2,
    parameter int unsigned USED_W  = 3,
    parameter int unsigned BURST_W = 6,
    parameter int unsigned PAGE_W  = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ USED_W-1:0] used_q,
    input logic [ USED_W-1:0] to_load_q,
    input logic               release_slot,
    input logic               issue_valid,
    input logic               issue_grant,
    input logic               issue_failed,
    input logic               issue_error,
    input logic [BURST_W-1:0] burst_q,
    input logic               last_q,
    input logic [ PAGE_W-1:0] page_beat,
    input logic               close_valid,
    input logic [ SLOT_W-1:0] close_slot,
    input logic [  SLOTS-1:0] slot_idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Bursts
  // ===========================================================================
  grant_on_request :
  assert property (issue_grant |-> issue_valid && !issue_failed)
  else $error("FAIL: %m: burst granted without a request or for a failed transfer");

  // The failing beat or response of the transfer being issued stops it in the
  // same cycle
  no_grant_on_error :
  assert property (issue_error |-> !issue_grant)
  else $error("FAIL: %m: burst granted in the cycle of its transfer's error");

  burst_size :
  assert property (issue_valid |-> burst_q != '0 && burst_q <= BURST_W'(32))
  else $error("FAIL: %m: burst of %0d beats requested", burst_q);

  // A burst is short only at the end of its transfer or of a 4 KiB page
  burst_split :
  assert property (issue_grant |-> burst_q == BURST_W'(32) || last_q
      || (PAGE_W + 1)'(page_beat) + (PAGE_W + 1)'(burst_q) == (PAGE_W + 1)'(1 << PAGE_W))
  else $error("FAIL: %m: burst of %0d beats ends inside a page and a transfer", burst_q);

  // Every returned burst was granted to its slot
  close_open :
  assert property (close_valid |-> !slot_idle[close_slot])
  else $error("FAIL: %m: burst of slot %0d closed with none open", close_slot);

  // ===========================================================================
  // Slots
  // ===========================================================================
  slots_in_range :
  assert property (used_q <= USED_W'(SLOTS) && to_load_q <= used_q)
  else $error("FAIL: %m: %0d slots used, %0d waiting to issue", used_q, to_load_q);

  release_in_use :
  assert property (release_slot |-> used_q != '0)
  else $error("FAIL: %m: slot released with none in use");

endmodule

bind ptd_dma_burst_gen ptd_dma_burst_gen_chk #(
    .SLOTS  (SLOTS),
    .SLOT_W (SLOT_W),
    .USED_W (USED_W),
    .BURST_W(BURST_W),
    .PAGE_W (PAGE_W)
) u_burst_gen_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .used_q      (used_q),
    .to_load_q   (to_load_q),
    .release_slot(release_slot),
    .issue_valid (issue_valid),
    .issue_grant (issue_grant),
    .issue_failed(issue_failed),
    .issue_error (iss_valid_q && fail_valid && tag_slot == iss_slot_q),
    .burst_q     (burst_q),
    .last_q      (last_q),
    .page_beat   (next_beat_q[PAGE_W-1:0]),
    .close_valid (close_valid),
    .close_slot  (close_slot),
    .slot_idle   (slot_idle)
);
