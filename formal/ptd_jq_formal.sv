// =============================================================================
// ptd_jq_formal.sv : job queue proof harness, small rings
// =============================================================================

module ptd_jq_formal
  import ptd_pkg::*;
#(
    parameter int unsigned RING_LOG = 1,
    parameter int unsigned CPL_LOG  = 1,
    parameter int unsigned DRAIN    = 48
) (
    input logic clk,

    // software
    input logic [1:0] doorbell,
    input logic       cpl_consume,
    input logic       err_clear,

    // descriptor reads
    input logic desc_req_ready,
    input logic desc_data_valid,
    input logic desc_data_err,
    input logic desc_data_slverr,

    // completion writes
    input logic cpl_req_ready,
    input logic cpl_data_ready,
    input logic cpl_rsp_valid,
    input logic cpl_rsp_err,

    // decoder and encoder pipelines
    input logic [1:0] unit_accept,
    input logic [1:0] unit_finish,
    input logic [1:0] unit_fail,

    // cooperative environment from here on
    input logic quiet
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned UNIT_DEPTH = 2;
  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;
  localparam ring_idx_t RING_MASK = ring_idx_t'((1 << RING_LOG) - 1);
  localparam ring_idx_t CPL_MASK = ring_idx_t'((1 << CPL_LOG) - 1);
  localparam addr_t DEC_BASE = addr_t'('h1_0000);
  localparam addr_t ENC_BASE = addr_t'('h2_0000);
  localparam addr_t CPL_BASE = addr_t'('h3_0000);

  // ===========================================================================
  // Reset and the cooperative phase
  // ===========================================================================
  logic       rst_n;
  logic [1:0] reset_count;
  logic       calm;
  logic [7:0] calm_cycles;

  initial begin
    reset_count = '0;
    calm        = 1'b0;
    calm_cycles = '0;
  end

  assign rst_n = reset_count == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
    if (rst_n && quiet) calm <= 1'b1;
    if (calm && calm_cycles != '1) calm_cycles <= calm_cycles + 1'b1;
  end

  // ===========================================================================
  // Register file
  // ===========================================================================
  ptd_csr_if regs ();
  ptd_dma_rd_if desc_rd ();
  ptd_dma_wr_if cpl_wr ();
  ptd_job_if dec_job ();
  ptd_job_if dec_done ();
  ptd_job_if enc_job ();
  ptd_job_if enc_done ();
  logic                  irq;

  ring_idx_t [RINGS-1:0] prod;
  ring_idx_t             cpl_cons;
  logic      [RINGS-1:0] ring_call;
  logic                  cpl_take;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_call[ring] = !calm && doorbell[ring] &&
          ((prod[ring] + 1'b1) & RING_MASK) != regs.ring_cons[ring];
    end
    cpl_take = (calm || cpl_consume) && cpl_cons != regs.cpl_prod;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod     <= '0;
      cpl_cons <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_call[ring]) prod[ring] <= (prod[ring] + 1'b1) & RING_MASK;
      end
      if (cpl_take) cpl_cons <= (cpl_cons + 1'b1) & CPL_MASK;
    end
  end

  always_comb begin
    regs.ring_base      = {ENC_BASE, DEC_BASE};
    regs.ring_size      = {RING_LOG2_W'(RING_LOG), RING_LOG2_W'(RING_LOG)};
    regs.ring_enable    = '1;
    regs.ring_prod      = prod;
    regs.ring_reset     = '0;
    regs.cpl_base       = CPL_BASE;
    regs.cpl_size       = RING_LOG2_W'(CPL_LOG);
    regs.cpl_cons       = cpl_cons;
    regs.cpl_cons_write = cpl_take;
    regs.cpl_reset      = 1'b0;
    regs.irq_mask       = '1;
    regs.irq_clear      = '0;
    regs.coal_count     = COAL_COUNT_W'(1);
    regs.coal_timeout   = '0;
    regs.cpl_err_clear  = (calm || err_clear) && regs.cpl_err_valid;
  end

  // ===========================================================================
  // Descriptor read model
  // ===========================================================================
  // One transfer at a time. An error beat ends the transfer early.
  logic                          desc_open;
  logic [$clog2(DESC_BEATS)-1:0] desc_beat;
  logic                          desc_fail;

  assign desc_fail = !calm && desc_data_err;
  assign desc_rd.req_ready = calm || desc_req_ready;
  assign desc_rd.data_valid = desc_open && (calm || desc_data_valid);
  assign desc_rd.data_err = desc_rd.data_valid && desc_fail;
  assign desc_rd.data_resp   = desc_rd.data_err ? (desc_data_slverr ? RESP_SLVERR : RESP_DECERR)
                                                : RESP_OKAY;
  assign desc_rd.data_last = desc_fail || desc_beat == '1;
  assign desc_rd.data_bytes = desc_fail ? '0 : (BEAT_OFS_W + 1)'(BEAT_BYTES);

  // Descriptor contents are fixed. Every descriptor then fails its K check
  // and takes the same three checker cycles as any non-QPP job, and the
  // checker arithmetic stays out of the solver.
  assign desc_rd.data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_open <= 1'b0;
      desc_beat <= '0;
    end else if (desc_rd.req_valid && desc_rd.req_ready) begin
      desc_open <= 1'b1;
      desc_beat <= '0;
    end else if (desc_rd.data_valid && desc_rd.data_ready) begin
      desc_beat <= desc_beat + 1'b1;
      if (desc_rd.data_last) desc_open <= 1'b0;
    end
  end

  // ===========================================================================
  // Completion write model
  // ===========================================================================
  logic      cpl_req_done;
  logic      cpl_data_done;
  logic      cpl_open;
  logic      rec_ring;
  ring_idx_t rec_index;

  assign cpl_wr.req_ready  = calm || cpl_req_ready;
  assign cpl_wr.data_ready = calm || cpl_data_ready;
  assign cpl_open          = cpl_req_done && cpl_data_done;
  assign cpl_wr.rsp_valid  = cpl_open && (calm || cpl_rsp_valid);
  assign cpl_wr.rsp_err    = !calm && cpl_rsp_err;
  assign cpl_wr.rsp_resp   = cpl_wr.rsp_err ? RESP_SLVERR : RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_done  <= 1'b0;
      cpl_data_done <= 1'b0;
    end else if (cpl_wr.rsp_valid && cpl_wr.rsp_ready) begin
      cpl_req_done  <= 1'b0;
      cpl_data_done <= 1'b0;
    end else begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) cpl_req_done <= 1'b1;
      if (cpl_wr.data_valid && cpl_wr.data_ready) cpl_data_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_wr.data_valid && cpl_wr.data_ready) begin
      rec_ring  <= cpl_wr.data[REC_RING];
      rec_index <= cpl_wr.data[REC_INDEX+:RING_IDX_W];
    end
  end

  // ===========================================================================
  // Decoder and encoder pipelines
  // ===========================================================================
  // Each holds up to two jobs in order and can end any of them with a DMA error
  ptd_jq_formal_unit #(
      .DEPTH(UNIT_DEPTH)
  ) u_decoder (
      .clk   (clk),
      .rst_n (rst_n),
      .calm  (calm),
      .accept(unit_accept[RING_DEC]),
      .finish(unit_finish[RING_DEC]),
      .fail  (unit_fail[RING_DEC]),
      .job_in(dec_job.dst),
      .done  (dec_done.src)
  );

  ptd_jq_formal_unit #(
      .DEPTH(UNIT_DEPTH)
  ) u_encoder (
      .clk   (clk),
      .rst_n (rst_n),
      .calm  (calm),
      .accept(unit_accept[RING_ENC]),
      .finish(unit_finish[RING_ENC]),
      .fail  (unit_fail[RING_ENC]),
      .job_in(enc_job.dst),
      .done  (enc_done.src)
  );

  ptd_job_queue dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .regs    (regs.jq),
      .desc_rd (desc_rd.client),
      .cpl_wr  (cpl_wr.client),
      .dec_job (dec_job.src),
      .dec_done(dec_done.dst),
      .enc_job (enc_job.src),
      .enc_done(enc_done.dst),
      .irq     (irq)
  );

  // ===========================================================================
  // Fetch and completion scoreboard
  // ===========================================================================
  logic                               fetch;
  logic                               fetch_ring;
  ring_idx_t                          fetch_index;
  logic                               record;
  logic      [RINGS-1:0][COUNT_W-1:0] fetched;
  logic      [RINGS-1:0][COUNT_W-1:0] completed;

  assign fetch = desc_rd.req_valid && desc_rd.req_ready;
  assign fetch_ring = desc_rd.req_addr >= ENC_BASE;
  assign fetch_index = ring_idx_t'((desc_rd.req_addr - (fetch_ring ? ENC_BASE : DEC_BASE))
                                   >> DESC_ALIGN_W);
  assign record = cpl_wr.rsp_valid && cpl_wr.rsp_ready && !cpl_wr.rsp_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched   <= '0;
      completed <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (fetch && fetch_ring == ring[0] && fetched[ring] != '1) begin
          fetched[ring] <= fetched[ring] + 1'b1;
        end
        if (record && rec_ring == ring[0] && completed[ring] != '1) begin
          completed[ring] <= completed[ring] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    always_ff @(posedge clk) begin
      if (rst_n && fetch && fetch_ring == ring[0]) begin
        a_fetch_order : assert (fetch_index == (ring_idx_t'(fetched[ring]) & RING_MASK));
      end
      if (rst_n && record && rec_ring == ring[0]) begin
        a_complete_order : assert (rec_index == (ring_idx_t'(completed[ring]) & RING_MASK));
        a_complete_fetched : assert (completed[ring] < fetched[ring]);
      end
      if (rst_n && calm_cycles == 8'(DRAIN)) begin
        a_drained : assert (completed[ring] == fetched[ring] && regs.ring_cons[ring] == prod[ring]);
      end
    end
  end

  always_ff @(posedge clk) begin
    c_wrap : cover (completed[RING_DEC] == COUNT_W'(3) && completed[RING_ENC] != '0);
    c_error_record : cover (rst_n && regs.cpl_err_valid && calm_cycles == 8'(DRAIN));
  end

endmodule
