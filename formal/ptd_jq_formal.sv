// =============================================================================
// ptd_jq_formal.sv : job queue proof harness, small rings
// =============================================================================

module ptd_jq_formal
  import ptd_pkg::*;
#(
    parameter int unsigned RING_LOG = 1,
    parameter int unsigned CPL_LOG  = 1,
    parameter int unsigned CALM_BY     = 6,
    parameter int unsigned DRAIN_FIRST = 40,
    parameter int unsigned DRAIN_NEXT  = 8,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned BURST_DESCS = 2,
    parameter int unsigned CPL_SLOTS   = 2,
    parameter int unsigned CPL_BURST   = 2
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

    // decoder and encoder paths
    input logic [1:0] unit_accept,
    input logic [1:0] unit_finish,
    input logic [1:0] unit_fail,

    // cooperative environment from here on
    input logic quiet
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned OPEN_W = 4;
  localparam int unsigned SLOTS = 1 << CPL_LOG;
  localparam int unsigned UNIT_DEPTH = 2;
  localparam int unsigned RD_TRANSFERS = 2;
  localparam int unsigned WR_TRANSFERS = 2;
  localparam int unsigned REC_BYTES = 32;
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
  // Once quiet is seen, or CALM_BY cycles after reset at the latest, software
  // stops ringing doorbells and every port of the environment turns ready.
  logic       rst_n;
  logic [1:0] reset_count;
  logic       calm;
  logic [7:0] calm_cycles;
  logic [7:0] free_cycles;

  initial begin
    reset_count = '0;
    calm        = 1'b0;
    calm_cycles = '0;
    free_cycles = '0;
  end

  assign rst_n = reset_count == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
    if (rst_n && !calm) free_cycles <= free_cycles + 1'b1;
    if (rst_n && (quiet || free_cycles == 8'(CALM_BY))) calm <= 1'b1;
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

  // Software keeps at most size - 1 descriptors in a ring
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
  // Descriptor reads
  // ===========================================================================
  // Transfers return in request order. A failing beat carries last and err
  // and ends its transfer, as the read client port describes.
  logic     [RD_TRANSFERS-1:0] rd_open;
  dma_len_t [RD_TRANSFERS-1:0] rd_beats;
  logic                        rd_head;
  logic                        rd_tail;
  dma_len_t                    rd_beat;
  logic                        rd_fail;
  logic                        rd_push;
  logic                        rd_pop;

  assign rd_fail            = !calm && desc_data_err;
  assign desc_rd.req_ready  = !rd_open[rd_tail] && (calm || desc_req_ready);
  assign desc_rd.data_valid = rd_open[rd_head] && (calm || desc_data_valid);
  assign desc_rd.data_err   = desc_rd.data_valid && rd_fail;
  assign desc_rd.data_resp  = desc_rd.data_err ? (desc_data_slverr ? RESP_SLVERR : RESP_DECERR)
                                               : RESP_OKAY;
  assign desc_rd.data_last  = rd_fail || rd_beat == rd_beats[rd_head] - 1'b1;
  assign desc_rd.data_bytes = rd_fail ? '0 : (BEAT_OFS_W + 1)'(BEAT_BYTES);
  assign rd_push            = desc_rd.req_valid && desc_rd.req_ready;
  assign rd_pop             = desc_rd.data_valid && desc_rd.data_ready && desc_rd.data_last;

  // Descriptor contents are fixed at zero. Every descriptor then fails its K
  // check and runs through its ring's path with an error status, and the
  // checker arithmetic stays out of the solver.
  assign desc_rd.data       = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= '0;
      rd_head <= 1'b0;
      rd_tail <= 1'b0;
      rd_beat <= '0;
    end else begin
      if (rd_push) begin
        rd_open[rd_tail]  <= 1'b1;
        rd_beats[rd_tail] <= dma_len_t'(desc_rd.req_len >> BEAT_OFS_W);
        rd_tail           <= !rd_tail;
      end
      if (rd_pop) begin
        rd_open[rd_head] <= 1'b0;
        rd_head          <= !rd_head;
        rd_beat          <= '0;
      end else if (desc_rd.data_valid && desc_rd.data_ready) begin
        rd_beat <= rd_beat + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Completion writes
  // ===========================================================================
  // Requests, data and responses each keep request order. Every data beat is
  // one record and lands in the slot memory at once.
  logic      [WR_TRANSFERS-1:0] wr_open;
  logic      [WR_TRANSFERS-1:0] wr_filled;
  ring_idx_t [WR_TRANSFERS-1:0] wr_slot;
  dma_len_t  [WR_TRANSFERS-1:0] wr_beats;
  logic                         wr_head;
  logic                         wr_fill;
  logic                         wr_tail;
  dma_len_t                     wr_beat;
  logic                         wr_push;
  logic                         wr_data;
  logic                         wr_done;
  ring_idx_t                    beat_slot;

  assign cpl_wr.req_ready  = !wr_open[wr_tail] && (calm || cpl_req_ready);
  assign cpl_wr.data_ready = wr_open[wr_fill] && !wr_filled[wr_fill] && (calm || cpl_data_ready);
  assign cpl_wr.rsp_valid  = wr_open[wr_head] && wr_filled[wr_head] && (calm || cpl_rsp_valid);
  assign cpl_wr.rsp_err    = !calm && cpl_rsp_err;
  assign cpl_wr.rsp_resp   = cpl_wr.rsp_err ? RESP_SLVERR : RESP_OKAY;
  assign wr_push           = cpl_wr.req_valid && cpl_wr.req_ready;
  assign wr_data           = cpl_wr.data_valid && cpl_wr.data_ready;
  assign wr_done           = cpl_wr.rsp_valid && cpl_wr.rsp_ready;
  assign beat_slot         = (wr_slot[wr_fill] + ring_idx_t'(wr_beat)) & CPL_MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_open   <= '0;
      wr_filled <= '0;
      wr_head   <= 1'b0;
      wr_fill   <= 1'b0;
      wr_tail   <= 1'b0;
      wr_beat   <= '0;
    end else begin
      if (wr_push) begin
        wr_open[wr_tail]  <= 1'b1;
        wr_slot[wr_tail]  <= ring_idx_t'((cpl_wr.req_addr - CPL_BASE) / REC_BYTES) & CPL_MASK;
        wr_beats[wr_tail] <= dma_len_t'(cpl_wr.req_len / REC_BYTES);
        wr_tail           <= !wr_tail;
      end
      if (wr_data) begin
        if (cpl_wr.data_last) begin
          wr_filled[wr_fill] <= 1'b1;
          wr_fill            <= !wr_fill;
          wr_beat            <= '0;
        end else begin
          wr_beat <= wr_beat + 1'b1;
        end
      end
      if (wr_done) begin
        wr_open[wr_head]   <= 1'b0;
        wr_filled[wr_head] <= 1'b0;
        wr_head            <= !wr_head;
      end
    end
  end

  // Slot memory of the completion ring
  logic      [SLOTS-1:0] slot_written;
  logic      [SLOTS-1:0] slot_ring;
  ring_idx_t [SLOTS-1:0] slot_index;
  ring_idx_t             retire_slot;
  logic                  retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_written <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (wr_data && beat_slot == ring_idx_t'(slot)) begin
          slot_written[slot] <= 1'b1;
          slot_ring[slot]    <= cpl_wr.data[REC_RING];
          slot_index[slot]   <= cpl_wr.data[REC_INDEX+:RING_IDX_W];
        end else if (retire && retire_slot == ring_idx_t'(slot)) begin
          slot_written[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Decoder and encoder paths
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

  ptd_job_queue #(
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .BURST_DESCS  (BURST_DESCS),
      .TRANSFERS    (RD_TRANSFERS),
      .DEC_CHECKERS (1),
      .ENC_CHECKERS (1),
      .CPL_SLOTS    (CPL_SLOTS),
      .CPL_BURST    (CPL_BURST),
      .CPL_TRANSFERS(WR_TRANSFERS)
  ) dut (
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
  // Consumed and retired descriptors
  // ===========================================================================
  // A descriptor is consumed when CONS passes it and retired when CPL_PROD
  // passes its record. Between the two it is held somewhere in the queue, a
  // checker, a path or the completion unit.
  ring_idx_t [RINGS-1:0]             cons_last;
  ring_idx_t [RINGS-1:0]             cons_step;
  ring_idx_t                         cpl_prod_last;
  ring_idx_t                         cpl_step;
  ring_idx_t [RINGS-1:0]             next_record;
  logic      [RINGS-1:0][OPEN_W-1:0] open;
  logic      [RINGS-1:0]             consume;
  logic                              retire_ring;
  ring_idx_t                         retire_index;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      cons_step[ring] = (regs.ring_cons[ring] - cons_last[ring]) & RING_MASK;
      consume[ring]   = cons_step[ring] != '0;
    end
    cpl_step     = (regs.cpl_prod - cpl_prod_last) & CPL_MASK;
    retire       = cpl_step != '0;
    retire_slot  = cpl_prod_last;
    retire_ring  = slot_ring[retire_slot[CPL_LOG-1:0]];
    retire_index = slot_index[retire_slot[CPL_LOG-1:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons_last     <= '0;
      cpl_prod_last <= '0;
      next_record   <= '0;
      open          <= '0;
    end else begin
      cons_last     <= regs.ring_cons;
      cpl_prod_last <= regs.cpl_prod;
      for (int ring = 0; ring < RINGS; ring++) begin
        if (retire && retire_ring == ring[0]) begin
          next_record[ring] <= (next_record[ring] + 1'b1) & RING_MASK;
        end
        open[ring] <= open[ring] + OPEN_W'(consume[ring])
                      - OPEN_W'(retire && retire_ring == ring[0]);
      end
    end
  end

  // ===========================================================================
  // Drain bound
  // ===========================================================================
  // Jobs pending as the cooperative phase starts, counted against the
  // registered CONS so that a descriptor stepping from its ring into the
  // queue is never missed.
  logic [7:0] pending;
  logic [8:0] drain_sum;
  logic [7:0] drain_limit;

  always_comb begin
    pending = '0;
    for (int ring = 0; ring < RINGS; ring++) begin
      pending += 8'(open[ring]) + 8'((prod[ring] - cons_last[ring]) & RING_MASK);
    end
    drain_sum = 9'(DRAIN_FIRST) + 9'(DRAIN_NEXT) * (9'(pending) - 9'd1);
  end

  always_ff @(posedge clk) begin
    if (calm && calm_cycles == '0) begin
      if (pending == '0) drain_limit <= 8'd1;
      else if (drain_sum > 9'd255) drain_limit <= 8'd255;
      else drain_limit <= 8'(drain_sum);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_cpl_step : assert (cpl_step == '0 || cpl_step == ring_idx_t'(1));
      a_cpl_range : assert ((regs.cpl_prod & ~CPL_MASK) == '0);
      if (retire) begin
        a_record_written : assert (slot_written[retire_slot[CPL_LOG-1:0]]);
        a_record_order : assert (retire_index == next_record[retire_ring]);
        a_record_consumed : assert (open[retire_ring] != '0);
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_cons_step : assert (cons_step[ring] == '0 || cons_step[ring] == ring_idx_t'(1));
        a_cons_range : assert ((regs.ring_cons[ring] & ~RING_MASK) == '0);
        a_open_bound : assert (open[ring] != '1);
        if (calm_cycles != '0 && calm_cycles == drain_limit) begin
          a_drained : assert (open[ring] == '0 && regs.ring_cons[ring] == prod[ring]);
        end
      end
    end
  end

endmodule
