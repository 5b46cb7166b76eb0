// =============================================================================
// ptd_job_queue.sv : descriptor rings, checks and completion
// =============================================================================

module ptd_job_queue
  import ptd_pkg::*;
#(
    parameter bit          ENCODER_EN    = 1'b1,
    parameter bit          HARQ_EN       = 1'b1,
    parameter bit          TABLE_EN      = 1'b1,
    parameter bit          SOFT_OUT_EN   = 1'b1,
    parameter int unsigned QUEUE_DEPTH   = 16,
    parameter int unsigned BURST_DESCS   = 8,
    parameter int unsigned TRANSFERS     = 4,
    parameter int unsigned DEC_CHECKERS  = 2,
    parameter int unsigned ENC_CHECKERS  = 3,
    parameter int unsigned CPL_SLOTS     = 16,
    parameter int unsigned CPL_BURST     = 8,
    parameter int unsigned CPL_TRANSFERS = 4
) (
    input logic clk,
    input logic rst_n,

    ptd_csr_if.jq regs,

    ptd_dma_rd_if.client desc_rd,
    ptd_dma_wr_if.client cpl_wr,

    ptd_job_if.src dec_job,
    ptd_job_if.dst dec_done,
    ptd_job_if.src enc_job,
    ptd_job_if.dst enc_done,

    output logic irq
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned INFLIGHT_W = 8;
  localparam int unsigned COUNT_W = $clog2(BURST_DESCS + 1);
  localparam int unsigned HELD_W = $clog2(QUEUE_DEPTH + DEC_CHECKERS + ENC_CHECKERS + 2);

  // Completion sources
  localparam int unsigned SRC_DEC = 0;
  localparam int unsigned SRC_ENC = 1;
  localparam int unsigned SRC_LOCAL = 2;

  // ===========================================================================
  // Fetch
  // ===========================================================================
  logic      [  RINGS-1:0] beat_valid;
  logic      [        1:0] beat_number;
  beat_t                   beat_data;
  logic      [  RINGS-1:0] push_valid;
  ring_idx_t               push_index;
  logic                    push_err;
  logic      [        1:0] push_resp;
  logic      [  RINGS-1:0] queue_pop;
  logic                    issue;
  ring_e                   issue_ring;
  ring_idx_t               issue_first;
  logic      [COUNT_W-1:0] issue_count;
  logic                    release_valid;
  logic      [COUNT_W-1:0] release_count;

  ptd_jq_fetch #(
      .RINGS      (RINGS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .BURST_DESCS(BURST_DESCS),
      .TRANSFERS  (TRANSFERS)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_base    (regs.ring_base),
      .ring_size    (regs.ring_size),
      .ring_enable  (regs.ring_enable),
      .ring_prod    (regs.ring_prod),
      .ring_reset   (regs.ring_reset),
      .ring_cons    (regs.ring_cons),
      .ring_active  (regs.ring_active),
      .desc_rd      (desc_rd),
      .beat_valid   (beat_valid),
      .beat_number  (beat_number),
      .beat_data    (beat_data),
      .push_valid   (push_valid),
      .push_index   (push_index),
      .push_err     (push_err),
      .push_resp    (push_resp),
      .queue_pop    (queue_pop),
      .issue        (issue),
      .issue_ring   (issue_ring),
      .issue_first  (issue_first),
      .issue_count  (issue_count),
      .release_valid(release_valid),
      .release_count(release_count)
  );

  // ===========================================================================
  // Ring queues and checks
  // ===========================================================================
  // Each ring has its own queue and checkers, so a job stuck behind a busy
  // decoder or encoder never holds up the other ring.
  logic [RINGS-1:0]             ring_valid;
  logic [RINGS-1:0]             ring_ready;
  job_t [RINGS-1:0]             ring_job;
  logic [RINGS-1:0][HELD_W-1:0] ring_held;
  logic                         local_ready;

  ptd_jq_ring #(
      .RING       (RING_DEC),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CHECKERS   (DEC_CHECKERS),
      .HELD_W     (HELD_W),
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_dec_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid[RING_DEC]),
      .beat_number(beat_number),
      .beat_data  (beat_data),
      .push_valid (push_valid[RING_DEC]),
      .push_index (push_index),
      .push_err   (push_err),
      .push_resp  (push_resp),
      .queue_pop  (queue_pop[RING_DEC]),
      .job_valid  (ring_valid[RING_DEC]),
      .job_ready  (ring_ready[RING_DEC]),
      .job        (ring_job[RING_DEC]),
      .held       (ring_held[RING_DEC])
  );

  ptd_jq_ring #(
      .RING       (RING_ENC),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CHECKERS   (ENC_CHECKERS),
      .HELD_W     (HELD_W),
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_enc_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid[RING_ENC]),
      .beat_number(beat_number),
      .beat_data  (beat_data),
      .push_valid (push_valid[RING_ENC]),
      .push_index (push_index),
      .push_err   (push_err),
      .push_resp  (push_resp),
      .queue_pop  (queue_pop[RING_ENC]),
      .job_valid  (ring_valid[RING_ENC]),
      .job_ready  (ring_ready[RING_ENC]),
      .job        (ring_job[RING_ENC]),
      .held       (ring_held[RING_ENC])
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Without the encoder, encode-ring jobs go straight to completion
  assign dec_job.valid        = ring_valid[RING_DEC];
  assign dec_job.job          = ring_job[RING_DEC];
  assign ring_ready[RING_DEC] = dec_job.ready;
  assign ring_ready[RING_ENC] = ENCODER_EN ? enc_job.ready : local_ready;

  // ===========================================================================
  // Completion
  // ===========================================================================
  logic      [SOURCES-1:0] done_valid;
  logic      [SOURCES-1:0] done_ready;
  job_t      [SOURCES-1:0] done_job;
  logic                    record_done;
  logic                    record_error;
  ring_idx_t               record_index;

  always_comb begin
    done_valid[SRC_DEC]    = dec_done.valid;
    done_job[SRC_DEC]      = dec_done.job;
    done_job[SRC_DEC].ring = RING_DEC;
    done_valid[SRC_LOCAL]  = ring_valid[RING_ENC] && !ENCODER_EN;
    done_job[SRC_LOCAL]    = ring_job[RING_ENC];
    done_valid[SRC_ENC]    = 1'b0;
    done_job[SRC_ENC]      = '0;
    done_job[SRC_ENC].ring = RING_ENC;
    if (ENCODER_EN) begin
      done_valid[SRC_ENC] = enc_done.valid;
      done_job[SRC_ENC] = enc_done.job;
      done_job[SRC_ENC].ring = RING_ENC;
    end
  end

  assign dec_done.ready = done_ready[SRC_DEC];
  assign local_ready    = done_ready[SRC_LOCAL];

  if (ENCODER_EN) begin : g_encoder
    assign enc_job.valid  = ring_valid[RING_ENC];
    assign enc_job.job    = ring_job[RING_ENC];
    assign enc_done.ready = done_ready[SRC_ENC];
  end else begin : g_no_encoder
    assign enc_job.valid  = 1'b0;
    assign enc_job.job    = '0;
    assign enc_done.ready = 1'b0;
  end

  ring_idx_t                           take_slot;
  logic      [$clog2(CPL_SLOTS+1)-1:0] records_held;
  logic                                jobs_ahead;

  ptd_jq_complete #(
      .SOURCES      (SOURCES),
      .CPL_SLOTS    (CPL_SLOTS),
      .CPL_BURST    (CPL_BURST),
      .CPL_TRANSFERS(CPL_TRANSFERS)
  ) u_complete (
      .clk          (clk),
      .rst_n        (rst_n),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_job     (done_job),
      .cpl_base     (regs.cpl_base),
      .cpl_size     (regs.cpl_size),
      .cpl_cons     (regs.cpl_cons),
      .cpl_reset    (regs.cpl_reset),
      .cpl_prod     (regs.cpl_prod),
      .cpl_err_valid(regs.cpl_err_valid),
      .cpl_err_resp (regs.cpl_err_resp),
      .cpl_err_index(regs.cpl_err_index),
      .cpl_err_clear(regs.cpl_err_clear),
      .record_done  (record_done),
      .record_error (record_error),
      .record_index (record_index),
      .take_slot    (take_slot),
      .records_held (records_held),
      .jobs_ahead   (jobs_ahead),
      .cpl_wr       (cpl_wr)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  ptd_jq_irq u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cpl_size      (regs.cpl_size),
      .cpl_prod      (regs.cpl_prod),
      .cpl_cons      (regs.cpl_cons),
      .cpl_cons_write(regs.cpl_cons_write),
      .cpl_reset     (regs.cpl_reset),
      .cpl_err_valid (regs.cpl_err_valid),
      .record_done   (record_done),
      .record_error  (record_error),
      .record_index  (record_index),
      .coal_count    (regs.coal_count),
      .coal_timeout  (regs.coal_timeout),
      .irq_mask      (regs.irq_mask),
      .irq_clear     (regs.irq_clear),
      .irq_status    (regs.irq_status),
      .irq           (irq)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================
  // Counts descriptors from their read request to their record reaching
  // memory. Descriptors of a transfer that are read again leave at its end.
  logic [INFLIGHT_W-1:0] inflight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + (issue ? INFLIGHT_W'(issue_count) : '0) -
          (release_valid ? INFLIGHT_W'(release_count) : '0) - INFLIGHT_W'(record_done);
    end
  end

  assign regs.busy = inflight != '0;

  // A descriptor counted here without a taken record is a job still ahead of
  // the completion writer. The flag is registered to keep the count off the
  // write decision, and a stale value only moves a partial write by a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) jobs_ahead <= 1'b0;
    else jobs_ahead <= inflight != INFLIGHT_W'(records_held);
  end

endmodule
