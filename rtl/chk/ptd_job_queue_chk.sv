// =============================================================================
// ptd_job_queue_chk.sv : job queue handshake and ordering checker
// =============================================================================

module ptd_job_queue_chk
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned INFLIGHT_W  = 8,
    parameter int unsigned BURST_DESCS = 8,
    parameter int unsigned CPL_BURST   = 8,
    parameter int unsigned CPL_SLOTS   = 16,
    parameter int unsigned COUNT_W     = 4,
    parameter int unsigned HELD_W      = 5,
    parameter int unsigned RECORDS_W   = 5
) (
    input logic clk,
    input logic rst_n,

    // descriptor read client
    input logic     desc_req_valid,
    input logic     desc_req_ready,
    input addr_t    desc_req_addr,
    input dma_len_t desc_req_len,

    // completion write client
    input logic     cpl_req_valid,
    input logic     cpl_req_ready,
    input addr_t    cpl_req_addr,
    input dma_len_t cpl_req_len,
    input logic     cpl_data_valid,
    input logic     cpl_data_ready,
    input beat_t    cpl_data,
    input logic     cpl_rsp_valid,
    input logic     cpl_rsp_ready,
    input logic     cpl_rsp_err,
    input logic     cpl_err_valid,

    // job tokens
    input logic dec_job_valid,
    input logic dec_job_ready,
    input job_t dec_job,
    input logic enc_job_valid,
    input logic enc_job_ready,
    input job_t enc_job,

    // ring registers
    input logic      [1:0][RING_LOG2_W-1:0] ring_size,
    input logic      [1:0]                  ring_enable,
    input ring_idx_t [1:0]                  ring_prod,
    input ring_idx_t [1:0]                  ring_cons,
    input logic      [1:0]                  ring_reset,
    input logic      [1:0]                  ring_active,
    input ring_idx_t [1:0]                  fetch_mask,

    // fetch events
    input logic                                issue,
    input ring_e                               issue_ring,
    input ring_idx_t                           issue_first,
    input logic      [COUNT_W-1:0]             issue_count,
    input logic      [        1:0]             push_valid,
    input ring_idx_t                           push_index,
    input logic                                push_err,
    input logic                                release_valid,
    input logic      [COUNT_W-1:0]             release_count,
    input logic      [        1:0][HELD_W-1:0] ring_held,

    // completion events
    input logic                        taken,
    input ring_e                       taken_ring,
    input ring_idx_t                   taken_index,
    input ring_idx_t                   take_slot,
    input logic      [  RECORDS_W-1:0] records_held,
    input logic                        record_done,
    input logic      [ INFLIGHT_W-1:0] inflight,
    input addr_t                       cpl_base,
    input logic      [RING_LOG2_W-1:0] cpl_size,
    input ring_idx_t                   cpl_prod,
    input ring_idx_t                   cpl_cons,
    input logic                        cpl_reset,
    input ring_idx_t                   cpl_size_mask,
    input logic                        irq
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned CPL_ALIGN_W = $clog2(CPL_BYTES);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_OFS_W = $clog2(PAGE_BYTES);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  desc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid && !desc_req_ready |=>
      desc_req_valid && $stable(
      desc_req_addr
  ) && $stable(
      desc_req_len
  ));
  cpl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid && !cpl_req_ready |=>
      cpl_req_valid && $stable(
      cpl_req_addr
  ) && $stable(
      cpl_req_len
  ));
  cpl_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_data_valid && !cpl_data_ready |=> cpl_data_valid && $stable(
      cpl_data
  ));

  dec_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_job_valid && !dec_job_ready |=> dec_job_valid && $stable(
      dec_job
  ));
  enc_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_job_valid && !enc_job_ready |=> enc_job_valid && $stable(
      enc_job
  ));

  // whole descriptors, at most a burst of them
  desc_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid |-> desc_req_len[DESC_ALIGN_W-1:0] == '0 && desc_req_len != '0 &&
      desc_req_len <= DMA_LEN_W'(BURST_DESCS * DESC_BYTES) &&
      desc_req_addr[DESC_ALIGN_W-1:0] == '0);
  cpl_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid |-> cpl_req_len[CPL_ALIGN_W-1:0] == '0 && cpl_req_len != '0 &&
      cpl_req_len <= DMA_LEN_W'(CPL_BURST * CPL_BYTES) &&
      cpl_req_addr[CPL_ALIGN_W-1:0] == '0);

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // ===========================================================================
  // Descriptor reads, per ring
  // ===========================================================================
  // The checker keeps its own fetch point and CONS. A failed descriptor
  // moves the fetch point back to the descriptor after it.
  ring_idx_t [RINGS-1:0] expect_issue;
  ring_idx_t [RINGS-1:0] expect_push;
  ring_idx_t [RINGS-1:0] size_mask;
  ring_idx_t [RINGS-1:0] issue_end;
  ring_idx_t [RINGS-1:0] issue_waiting;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      size_mask[ring]     = ~(RING_IDX_W'('1) << ring_size[ring]);
      issue_end[ring]     = issue_first + RING_IDX_W'(issue_count);
      issue_waiting[ring] = (ring_prod[ring] - issue_first) & size_mask[ring];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_issue <= '0;
      expect_push  <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_reset[ring]) begin
          expect_issue[ring] <= '0;
          expect_push[ring]  <= '0;
        end else begin
          if (push_valid[ring] && push_err) begin
            expect_issue[ring] <= (push_index + 1'b1) & size_mask[ring];
          end else if (issue && issue_ring == ring_e'(ring)) begin
            expect_issue[ring] <= issue_end[ring] & size_mask[ring];
          end
          if (push_valid[ring]) expect_push[ring] <= (push_index + 1'b1) & size_mask[ring];
        end
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_fetch
    issue_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue && issue_ring == ring_e'(ring) |-> issue_first == expect_issue[ring]);
    // never past PROD, never past the ring end, never on a disabled ring
    issue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue && issue_ring == ring_e'(ring) |->
        ring_enable[ring] && issue_count != '0 && issue_count <= COUNT_W'(BURST_DESCS) &&
        RING_IDX_W'(issue_count) <= issue_waiting[ring] &&
        (RING_IDX_W + 1)'(issue_end[ring]) <= (RING_IDX_W + 1)'(size_mask[ring]) + 1'b1);
    push_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid[ring] |-> push_index == expect_push[ring] && push_index == ring_cons[ring]);
    cons_follows_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_reset[ring] && !push_valid[ring] |=> $stable(
        ring_cons[ring]
    ));
    // a moved ring never receives a read of its old place
    reset_when_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) ring_reset[ring] |-> !ring_active[ring]);
    // fetch mask current while the ring is in use
    fetch_mask_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_enable[ring] || ring_active[ring] || push_valid[ring] ||
        (issue && issue_ring == ring_e'(ring)) |->
        fetch_mask[ring] == size_mask[ring]);
  end

  one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_valid[0] && push_valid[1]));

  // ===========================================================================
  // Jobs from queue push to record, per ring in descriptor order
  // ===========================================================================
  ring_idx_t             order[RINGS] [DEPTH];
  logic      [PTR_W-1:0] head [RINGS];
  logic      [PTR_W-1:0] tail [RINGS];
  logic      [  PTR_W:0] count[RINGS];
  logic                  pop  [RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      pop[ring] = taken && taken_ring == ring_e'(ring);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        head[ring]  <= '0;
        tail[ring]  <= '0;
        count[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (push_valid[ring]) begin
          order[ring][tail[ring]] <= push_index;
          tail[ring]              <= tail[ring] + 1'b1;
        end
        if (pop[ring]) head[ring] <= head[ring] + 1'b1;
        count[ring] <= count[ring] + (PTR_W + 1)'(push_valid[ring]) - (PTR_W + 1)'(pop[ring]);
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid[ring] |-> count[ring] != (PTR_W + 1)'(DEPTH));
    // a completion for a ring with nothing in flight is a duplicate
    no_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n) pop[ring] |-> count[ring] != '0);
    in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[ring] |-> taken_index == order[ring][head[ring]]);
    // the queue and checkers of the ring hold no more than was pushed
    queue_within_model :
    assert property (@(posedge clk) disable iff (!rst_n)
        (PTR_W + 1)'(ring_held[ring]) <= count[ring]);
  end

  // ===========================================================================
  // Every descriptor requested is in flight, queued or recorded
  // ===========================================================================
  logic [INFLIGHT_W-1:0] requested;
  logic [INFLIGHT_W-1:0] total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= '0;
    end else begin
      requested <= requested + (issue ? INFLIGHT_W'(issue_count) : '0) -
          (release_valid ? INFLIGHT_W'(release_count) : '0) -
          INFLIGHT_W'(push_valid[0] || push_valid[1]);
    end
  end

  assign total = requested + INFLIGHT_W'(count[0]) + INFLIGHT_W'(count[1]) +
      INFLIGHT_W'(records_held);

  busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) total == inflight);
  release_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_count <= COUNT_W'(BURST_DESCS));

  // ===========================================================================
  // Completion ring
  // ===========================================================================
  ring_idx_t cpl_mask;
  ring_idx_t expect_slot;
  logic      rewind_allowed;

  assign cpl_mask = ~(RING_IDX_W'('1) << cpl_size);

  always_ff @(posedge clk) begin
    if (!rst_n || cpl_reset) begin
      expect_slot    <= '0;
      rewind_allowed <= 1'b0;
    end else begin
      if (cpl_rsp_valid && cpl_rsp_ready && cpl_rsp_err) rewind_allowed <= 1'b1;
      if (cpl_req_valid && cpl_req_ready) begin
        expect_slot <= (ring_idx_t'(cpl_req_addr - cpl_base >> CPL_ALIGN_W) +
                        ring_idx_t'(cpl_req_len >> CPL_ALIGN_W)) & cpl_mask;
        rewind_allowed <= 1'b0;
      end
    end
  end

  // completion mask current while anything is in flight
  cpl_mask_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ring_enable) || inflight != '0 || records_held != '0 || taken || record_done |->
      cpl_size_mask == cpl_mask);

  prod_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_prod & ~cpl_mask) == '0);
  take_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> ((take_slot + 1'b1) & cpl_mask) != cpl_cons);
  records_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) records_held <= RECORDS_W'(CPL_SLOTS));
  record_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) record_done |-> records_held != '0);
  prod_by_record :
  assert property (@(posedge clk) disable iff (!rst_n) !record_done && !cpl_reset |=> $stable(
      cpl_prod
  ));
  // writes go to the next slot, or back to CPL_PROD after a failed write
  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid && cpl_req_ready |->
      ring_idx_t'(cpl_req_addr - cpl_base >> CPL_ALIGN_W) == expect_slot ||
      (rewind_allowed && ring_idx_t'(cpl_req_addr - cpl_base >> CPL_ALIGN_W) == cpl_prod));
  // no new write from a failed response until CPL_ERR.VALID is cleared
  write_stops_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_rsp_valid && cpl_rsp_ready && cpl_rsp_err) || cpl_err_valid |=>
      !cpl_req_valid || $past(
      cpl_req_valid && !cpl_req_ready
  ));
  write_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid |->
      (RING_IDX_W + 1)'(cpl_req_addr - cpl_base >> CPL_ALIGN_W) +
      (RING_IDX_W + 1)'(cpl_req_len >> CPL_ALIGN_W) <= (RING_IDX_W + 1)'(cpl_mask) + 1'b1);
  // one burst per write, so the DMA never splits a record write
  write_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid |->
      (DMA_LEN_W + 1)'(cpl_req_addr[PAGE_OFS_W-1:0]) + (DMA_LEN_W + 1)'(cpl_req_len) <=
      (DMA_LEN_W + 1)'(PAGE_BYTES));

endmodule

bind ptd_job_queue ptd_job_queue_chk #(
    .INFLIGHT_W (INFLIGHT_W),
    .BURST_DESCS(BURST_DESCS),
    .CPL_BURST  (CPL_BURST),
    .CPL_SLOTS  (CPL_SLOTS),
    .COUNT_W    (COUNT_W),
    .HELD_W     (HELD_W),
    .RECORDS_W  ($clog2(CPL_SLOTS + 1))
) u_job_queue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .desc_req_valid(desc_rd.req_valid),
    .desc_req_ready(desc_rd.req_ready),
    .desc_req_addr (desc_rd.req_addr),
    .desc_req_len  (desc_rd.req_len),
    .cpl_req_valid (cpl_wr.req_valid),
    .cpl_req_ready (cpl_wr.req_ready),
    .cpl_req_addr  (cpl_wr.req_addr),
    .cpl_req_len   (cpl_wr.req_len),
    .cpl_data_valid(cpl_wr.data_valid),
    .cpl_data_ready(cpl_wr.data_ready),
    .cpl_data      (cpl_wr.data),
    .cpl_rsp_valid (cpl_wr.rsp_valid),
    .cpl_rsp_ready (cpl_wr.rsp_ready),
    .cpl_rsp_err   (cpl_wr.rsp_err),
    .cpl_err_valid (regs.cpl_err_valid),
    .dec_job_valid (dec_job.valid),
    .dec_job_ready (dec_job.ready),
    .dec_job       (dec_job.job),
    .enc_job_valid (enc_job.valid),
    .enc_job_ready (enc_job.ready),
    .enc_job       (enc_job.job),
    .ring_size     (regs.ring_size),
    .ring_enable   (regs.ring_enable),
    .ring_prod     (regs.ring_prod),
    .ring_cons     (regs.ring_cons),
    .ring_reset    (regs.ring_reset),
    .ring_active   (regs.ring_active),
    .fetch_mask    (u_fetch.size_mask),
    .issue         (issue),
    .issue_ring    (issue_ring),
    .issue_first   (issue_first),
    .issue_count   (issue_count),
    .push_valid    (push_valid),
    .push_index    (push_index),
    .push_err      (push_err),
    .release_valid (release_valid),
    .release_count (release_count),
    .ring_held     (ring_held),
    .taken         (|done_ready),
    .taken_ring    (u_complete.taken.ring),
    .taken_index   (u_complete.taken.ring_index),
    .take_slot     (take_slot),
    .records_held  (records_held),
    .record_done   (record_done),
    .inflight      (inflight),
    .cpl_base      (regs.cpl_base),
    .cpl_size      (regs.cpl_size),
    .cpl_prod      (regs.cpl_prod),
    .cpl_cons      (regs.cpl_cons),
    .cpl_reset     (regs.cpl_reset),
    .cpl_size_mask (u_complete.size_mask),
    .irq           (irq)
);
