// =============================================================================
// ptd_job_queue_chk.sv : job queue handshake and ordering checker
// =============================================================================

module ptd_job_queue_chk
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH      = 32,
    parameter int unsigned INFLIGHT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // descriptor read client
    input logic     desc_req_valid,
    input logic     desc_req_ready,
    input addr_t    desc_req_addr,
    input dma_len_t desc_req_len,
    input logic     desc_data_valid,
    input logic     desc_data_ready,
    input logic     desc_data_last,

    // completion write client
    input logic     cpl_req_valid,
    input logic     cpl_req_ready,
    input addr_t    cpl_req_addr,
    input dma_len_t cpl_req_len,
    input logic     cpl_data_valid,
    input logic     cpl_data_ready,
    input beat_t    cpl_data,
    input logic     cpl_data_last,
    input logic     cpl_rsp_valid,
    input logic     cpl_rsp_ready,

    // job tokens
    input logic dec_job_valid,
    input logic dec_job_ready,
    input job_t dec_job,
    input logic enc_job_valid,
    input logic enc_job_ready,
    input job_t enc_job,

    // internal events
    input logic                        fetch_start,
    input logic                        fetched_valid,
    input logic                        fetched_ready,
    input ring_e                       fetched_ring,
    input ring_idx_t                   fetched_index,
    input logic                        checked_valid,
    input logic                        checked_ready,
    input logic                        taken,
    input ring_e                       taken_ring,
    input ring_idx_t                   taken_index,
    input logic                        record_done,
    input logic      [ INFLIGHT_W-1:0] inflight,
    input logic      [RING_LOG2_W-1:0] cpl_size,
    input ring_idx_t                   cpl_prod,
    input ring_idx_t                   cpl_cons,
    input logic                        irq
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);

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

  desc_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid |-> desc_req_len == DMA_LEN_W'(DESC_BYTES) &&
      desc_req_addr[$clog2(
      DESC_BYTES
  )-1:0] == '0);
  cpl_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid |-> cpl_req_len == DMA_LEN_W'(CPL_BYTES) &&
      cpl_req_addr[$clog2(
      CPL_BYTES
  )-1:0] == '0);
  cpl_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_data_valid |-> cpl_data_last);

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // ===========================================================================
  // Completion ring
  // ===========================================================================
  ring_idx_t size_mask;
  assign size_mask = ~(RING_IDX_W'('1) << cpl_size);

  prod_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_prod & ~size_mask) == '0);
  take_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> ((cpl_prod + 1'b1) & size_mask) != cpl_cons);

  // ===========================================================================
  // Jobs in flight, per ring in fetch order
  // ===========================================================================
  ring_idx_t             order    [RINGS] [DEPTH];
  logic      [PTR_W-1:0] head     [RINGS];
  logic      [PTR_W-1:0] tail     [RINGS];
  logic      [  PTR_W:0] count    [RINGS];
  logic                  fetching;
  logic                  writing;
  logic      [  PTR_W:0] total;
  logic                  push     [RINGS];
  logic                  pop      [RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      push[ring] = fetched_valid && fetched_ready && fetched_ring == ring_e'(ring);
      pop[ring]  = taken && taken_ring == ring_e'(ring);
    end
    total = count[0] + count[1] + (PTR_W + 1)'(fetching) + (PTR_W + 1)'(writing);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetching <= 1'b0;
      writing  <= 1'b0;
      for (int ring = 0; ring < RINGS; ring++) begin
        head[ring]  <= '0;
        tail[ring]  <= '0;
        count[ring] <= '0;
      end
    end else begin
      if (fetch_start) fetching <= 1'b1;
      else if (fetched_valid && fetched_ready) fetching <= 1'b0;
      if (taken) writing <= 1'b1;
      else if (record_done) writing <= 1'b0;
      for (int ring = 0; ring < RINGS; ring++) begin
        if (push[ring]) begin
          order[ring][tail[ring]] <= fetched_index;
          tail[ring]              <= tail[ring] + 1'b1;
        end
        if (pop[ring]) head[ring] <= head[ring] + 1'b1;
        count[ring] <= count[ring] + (PTR_W + 1)'(push[ring]) - (PTR_W + 1)'(pop[ring]);
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[ring] |-> count[ring] != (PTR_W + 1)'(DEPTH));
    // a completion for a ring with nothing in flight is a duplicate
    no_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n) pop[ring] |-> count[ring] != '0);
    in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[ring] |-> taken_index == order[ring][head[ring]]);
  end

  // the staging rule leaves the slot of a checked job's ring free
  slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) checked_valid |-> checked_ready);
  one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> !fetching);
  one_record :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> !writing);
  record_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) record_done |-> writing);
  busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) INFLIGHT_W'(total) == inflight);

  logic unused_inputs;
  assign unused_inputs = ^{desc_data_valid, desc_data_ready, desc_data_last, cpl_rsp_valid,
                           cpl_rsp_ready};

endmodule

bind ptd_job_queue ptd_job_queue_chk #(
    .INFLIGHT_W(INFLIGHT_W)
) u_job_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_req_valid (desc_rd.req_valid),
    .desc_req_ready (desc_rd.req_ready),
    .desc_req_addr  (desc_rd.req_addr),
    .desc_req_len   (desc_rd.req_len),
    .desc_data_valid(desc_rd.data_valid),
    .desc_data_ready(desc_rd.data_ready),
    .desc_data_last (desc_rd.data_last),
    .cpl_req_valid  (cpl_wr.req_valid),
    .cpl_req_ready  (cpl_wr.req_ready),
    .cpl_req_addr   (cpl_wr.req_addr),
    .cpl_req_len    (cpl_wr.req_len),
    .cpl_data_valid (cpl_wr.data_valid),
    .cpl_data_ready (cpl_wr.data_ready),
    .cpl_data       (cpl_wr.data),
    .cpl_data_last  (cpl_wr.data_last),
    .cpl_rsp_valid  (cpl_wr.rsp_valid),
    .cpl_rsp_ready  (cpl_wr.rsp_ready),
    .dec_job_valid  (dec_job.valid),
    .dec_job_ready  (dec_job.ready),
    .dec_job        (dec_job.job),
    .enc_job_valid  (enc_job.valid),
    .enc_job_ready  (enc_job.ready),
    .enc_job        (enc_job.job),
    .fetch_start    (fetch_start),
    .fetched_valid  (desc_valid),
    .fetched_ready  (desc_ready),
    .fetched_ring   (desc_ring),
    .fetched_index  (desc_index),
    .checked_valid  (checked_valid),
    .checked_ready  (checked_ready),
    .taken          (|done_ready),
    .taken_ring     (u_complete.taken.ring),
    .taken_index    (u_complete.taken.ring_index),
    .record_done    (record_done),
    .inflight       (inflight),
    .cpl_size       (regs.cpl_size),
    .cpl_prod       (regs.cpl_prod),
    .cpl_cons       (regs.cpl_cons),
    .irq            (irq)
);
