// =============================================================================
// ptd_job_queue.sv : descriptor rings, checks and completion
// =============================================================================

module ptd_job_queue
  import ptd_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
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

  // Completion sources
  localparam int unsigned SRC_DEC = 0;
  localparam int unsigned SRC_ENC = 1;
  localparam int unsigned SRC_LOCAL = 2;

  // ===========================================================================
  // Fetch
  // ===========================================================================
  logic                         fetch_start;
  ring_e                        fetch_ring;
  logic      [       RINGS-1:0] staged;
  logic                         desc_valid;
  logic                         desc_ready;
  logic      [DESC_BYTES*8-1:0] desc;
  ring_e                        desc_ring;
  ring_idx_t                    desc_index;
  logic                         desc_err;
  logic      [             1:0] desc_resp;

  ptd_jq_fetch #(
      .RINGS(RINGS)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .ring_base  (regs.ring_base),
      .ring_size  (regs.ring_size),
      .ring_enable(regs.ring_enable),
      .ring_prod  (regs.ring_prod),
      .ring_reset (regs.ring_reset),
      .ring_cons  (regs.ring_cons),
      .ring_open  (~staged),
      .desc_rd    (desc_rd),
      .fetch_start(fetch_start),
      .fetch_ring (fetch_ring),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc       (desc),
      .desc_ring  (desc_ring),
      .desc_index (desc_index),
      .desc_err   (desc_err),
      .desc_resp  (desc_resp)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic checked_valid;
  logic checked_ready;
  job_t checked_job;

  ptd_jq_check #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_ready (desc_ready),
      .in_desc  (desc),
      .in_ring  (desc_ring),
      .in_index (desc_index),
      .in_err   (desc_err),
      .in_resp  (desc_resp),
      .out_valid(checked_valid),
      .out_ready(checked_ready),
      .out_job  (checked_job)
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Each ring has one staging slot, and a ring is fetched only while nothing
  // of it is between fetch and its slot. A job stuck behind a busy decoder
  // or encoder then never holds up the other ring.
  logic [RINGS-1:0] slot_valid;
  logic [RINGS-1:0] slot_taken;
  job_t [RINGS-1:0] slot_job;
  logic             local_ready;

  assign checked_ready = !slot_valid[checked_job.ring];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged     <= '0;
      slot_valid <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (fetch_start && fetch_ring == ring_e'(ring)) begin
          staged[ring] <= 1'b1;
        end else if (slot_taken[ring]) begin
          staged[ring] <= 1'b0;
        end
        if (checked_valid && checked_ready && checked_job.ring == ring_e'(ring)) begin
          slot_valid[ring] <= 1'b1;
        end else if (slot_taken[ring]) begin
          slot_valid[ring] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (checked_valid && checked_ready) slot_job[checked_job.ring] <= checked_job;
  end

  // Without the encoder, encode-ring jobs go straight to completion
  assign dec_job.valid        = slot_valid[RING_DEC];
  assign dec_job.job          = slot_job[RING_DEC];
  assign slot_taken[RING_DEC] = dec_job.valid && dec_job.ready;
  assign slot_taken[RING_ENC] = slot_valid[RING_ENC] && (ENCODER_EN ? enc_job.ready : local_ready);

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
    done_valid[SRC_LOCAL]  = slot_valid[RING_ENC] && !ENCODER_EN;
    done_job[SRC_LOCAL]    = slot_job[RING_ENC];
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
    assign enc_job.valid  = slot_valid[RING_ENC];
    assign enc_job.job    = slot_job[RING_ENC];
    assign enc_done.ready = done_ready[SRC_ENC];
  end else begin : g_no_encoder
    assign enc_job.valid  = 1'b0;
    assign enc_job.job    = '0;
    assign enc_done.ready = 1'b0;
  end

  ptd_jq_complete #(
      .SOURCES(SOURCES)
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
  // Counts jobs from the start of their fetch to their record reaching memory
  logic [INFLIGHT_W-1:0] inflight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (fetch_start && !record_done) begin
      inflight <= inflight + 1'b1;
    end else if (record_done && !fetch_start) begin
      inflight <= inflight - 1'b1;
    end
  end

  assign regs.busy = inflight != '0;

endmodule
