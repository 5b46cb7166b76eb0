// =============================================================================
// ptd_jq_formal.sv : job queue proof harness, fetch to job tokens
// =============================================================================

module ptd_jq_formal
  import ptd_pkg::*;
#(
    parameter int unsigned RING_LOG    = 1,
    parameter bit          LIVE        = 1'b0,
    parameter int unsigned CALM_BY     = 255,
    parameter int unsigned DRAIN_FIRST = 40,
    parameter int unsigned DRAIN_NEXT  = 8,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned BURST_DESCS = 2
) (
    input logic clk,

    // software
    input logic [1:0]                         doorbell,
    input logic [1:0][  RING_LOG-1:0]         doorbell_step,
    input logic [1:0][(1<<RING_LOG)-1:0][1:0] doorbell_kind,
    input logic [1:0]                         enable_flip,
    input logic [1:0]                         ring_config,
    input logic [1:0]                         ring_config_short,

    // descriptor reads
    input logic desc_req_ready,
    input logic desc_data_valid,
    input logic desc_data_err,
    input logic desc_data_slverr,

    // decoder and encoder paths
    input logic [1:0] path_ready,

    // cooperative environment from here on
    input logic quiet
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned DESC_SLOTS = 1 << RING_LOG;
  localparam int unsigned CHECKERS = 1;
  localparam int unsigned RD_TRANSFERS = 2;
  localparam int unsigned OPEN_MAX = QUEUE_DEPTH + 1 + CHECKERS;
  localparam int unsigned OPEN_CAP = OPEN_MAX + 1;
  localparam int unsigned OPEN_W = $clog2(OPEN_CAP + 1);
  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned TAG_W = RING_LOG + 4;
  localparam addr_t DEC_BASE = addr_t'('h1_0000);
  localparam addr_t ENC_BASE = addr_t'('h2_0000);
  localparam addr_t CPL_BASE = addr_t'('h4_0000);
  localparam int unsigned ENC_BIT = 17;
  localparam int unsigned SLOT_LSB = DESC_ALIGN_W;

  // Descriptor kinds
  localparam logic [1:0] KIND_GOOD = 2'd0;
  localparam logic [1:0] KIND_BAD_K = 2'd1;
  localparam logic [1:0] KIND_BAD_QPP = 2'd2;
  localparam logic [1:0] KIND_BAD_E = 2'd3;

  typedef logic [RING_LOG-1:0] slot_t;

  // ===========================================================================
  // Reset and the cooperative phase
  // ===========================================================================
  // Only the liveness task has a cooperative phase. It starts when quiet is
  // first seen, or CALM_BY cycles after reset at the latest. From then on
  // software writes no register, both rings are enabled, the read port
  // answers every request at once without error, and both paths take every
  // job at once.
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
    if (LIVE && rst_n && !calm) free_cycles <= free_cycles + 1'b1;
    if (LIVE && rst_n && (quiet || free_cycles == 8'(CALM_BY))) calm <= 1'b1;
    if (calm && calm_cycles != '1) calm_cycles <= calm_cycles + 1'b1;
  end

  ptd_csr_if regs ();
  ptd_dma_rd_if desc_rd ();
  ptd_dma_wr_if cpl_wr ();
  ptd_job_if dec_job ();
  ptd_job_if dec_done ();
  ptd_job_if enc_job ();
  ptd_job_if enc_done ();
  logic irq;

  // ===========================================================================
  // Descriptor rings in memory
  // ===========================================================================
  // Software writes a slot's descriptor, of a free kind, as it rings the
  // doorbell past it, and flips the slot's generation bit. The tag carries
  // the kind, the generation bit, the ring and the slot. A slot from CONS to
  // PROD - 1 is left alone.
  logic  [RINGS-1:0][DESC_SLOTS-1:0][1:0] kind;
  logic  [RINGS-1:0][DESC_SLOTS-1:0]      generation;
  logic  [RINGS-1:0][DESC_SLOTS-1:0]      fetch_failed;
  logic  [RINGS-1:0]                      short_ring;
  logic  [RINGS-1:0]                      enable;
  slot_t [RINGS-1:0]                      prod;
  slot_t [RINGS-1:0]                      prod_last;
  slot_t [RINGS-1:0]                      ring_mask;
  slot_t [RINGS-1:0]                      cons;
  slot_t [RINGS-1:0]                      room;
  logic  [RINGS-1:0]                      ring_call;
  logic  [RINGS-1:0]                      ring_reset;

  // head transfer of the read model below
  logic                                   rd_head;
  logic  [RD_TRANSFERS-1:0]               rd_ring;
  slot_t                                  beat_slot;

  // The register file commits one write per cycle
  logic  [5:0]                            write;
  logic                                   write_one;

  assign write     = {doorbell, enable_flip, ring_config};
  assign write_one = !calm && (write & (write - 1'b1)) == '0;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring]  = short_ring[ring] ? slot_t'(1) : '1;
      cons[ring]       = slot_t'(regs.ring_cons[ring]);
      room[ring]       = ring_mask[ring] - ((prod[ring] - cons[ring]) & ring_mask[ring]);
      ring_reset[ring] = write_one && ring_config[ring] && !enable[ring] &&
          !regs.ring_active[ring];
      ring_call[ring]  = write_one && doorbell[ring] && doorbell_step[ring] != '0 &&
          doorbell_step[ring] <= room[ring];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod         <= '0;
      prod_last    <= '0;
      short_ring   <= '0;
      enable       <= '0;
      generation   <= '0;
      fetch_failed <= '0;
    end else begin
      prod_last <= prod;
      for (int ring = 0; ring < RINGS; ring++) begin
        if (calm) enable[ring] <= 1'b1;
        else if (write_one && enable_flip[ring]) enable[ring] <= !enable[ring];

        if (ring_reset[ring]) begin
          prod[ring]       <= '0;
          short_ring[ring] <= ring_config_short[ring];
        end else if (ring_call[ring]) begin
          prod[ring] <= (prod[ring] + doorbell_step[ring]) & ring_mask[ring];
          for (int step = 0; step < DESC_SLOTS; step++) begin
            automatic slot_t slot = (prod[ring] + slot_t'(step)) & ring_mask[ring];
            if (step < int'(doorbell_step[ring])) begin
              kind[ring][slot]         <= doorbell_kind[ring][slot];
              generation[ring][slot]   <= !generation[ring][slot];
              fetch_failed[ring][slot] <= 1'b0;
            end
          end
        end
      end

      if (desc_rd.data_valid && desc_rd.data_err) begin
        fetch_failed[rd_ring[rd_head]][beat_slot] <= 1'b1;
      end
    end
  end

  function automatic logic [TAG_W-1:0] tag_of(input logic [1:0] sort, input logic flip,
                                              input logic ring, input slot_t slot);
    return {sort, flip, ring, slot};
  endfunction

  // Only the first beat varies. The others hold addresses and scale factors
  // of zero, which pass their checks.
  function automatic beat_t first_beat(input logic ring, input logic [1:0] sort,
                                       input logic [TAG_W-1:0] tag);
    beat_t beat;
    beat = '0;
    beat[DESC_TAG*8+:TAG_W] = tag;
    beat[DESC_CTRL0*8+C0_OP_LSB+:C0_OP_W] = ring ? OP_ENCODE : OP_DECODE;
    beat[DESC_CTRL0*8+C0_K_LSB+:K_W] = (sort == KIND_BAD_K) ? '0 : K_W'(40);
    beat[DESC_CTRL0*8+C0_WIN_LSB+:WIN_COUNT_W] = WIN_COUNT_W'(1);
    beat[DESC_CTRL0*8+C0_MEM_LSB+:2] = 2'd3;
    beat[DESC_CTRL1*8+C1_POLY_FB_LSB+:POLY_W] = 4'b1011;
    beat[DESC_CTRL1*8+C1_POLY_FF_LSB+:POLY_W] = 4'b1101;
    beat[DESC_QPP*8+QPP_F1_LSB+:K_W] = (sort == KIND_BAD_QPP) ? K_W'(2) : K_W'(3);
    beat[DESC_QPP*8+QPP_F2_LSB+:K_W] = K_W'(10);
    beat[DESC_RATE*8+RATE_E_LSB+:E_W] = (sort == KIND_BAD_E) ? '0 : E_W'(120);
    beat[DESC_MASK*8+:MASK_W] = MASK_W'(1);
    beat[DESC_ITER*8+ITER_PERIOD_LSB+:PERIOD_W] = PERIOD_W'(1);
    beat[DESC_ITER*8+ITER_LIMIT_LSB+:HALF_W] = HALF_W'(8);
    return beat;
  endfunction

  // ===========================================================================
  // Register file
  // ===========================================================================
  // No job comes back from the paths, so the completion registers stay idle
  always_comb begin
    regs.ring_base      = {ENC_BASE, DEC_BASE};
    regs.ring_enable    = enable;
    regs.ring_reset     = ring_reset;
    regs.cpl_base       = CPL_BASE;
    regs.cpl_size       = RING_LOG2_W'(RING_LOG);
    regs.cpl_cons       = '0;
    regs.cpl_cons_write = 1'b0;
    regs.cpl_reset      = 1'b0;
    regs.irq_mask       = '1;
    regs.irq_clear      = '0;
    regs.coal_count     = COAL_COUNT_W'(1);
    regs.coal_timeout   = '0;
    regs.cpl_err_clear  = 1'b0;
    for (int ring = 0; ring < RINGS; ring++) begin
      regs.ring_size[ring] = short_ring[ring] ? RING_LOG2_W'(1) : RING_LOG2_W'(RING_LOG);
      regs.ring_prod[ring] = ring_idx_t'(prod[ring]);
    end
  end

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================
  // Transfers return in request order. A failing beat carries last and err
  // and ends its transfer, as the read client port describes.
  logic     [RD_TRANSFERS-1:0] rd_open;
  slot_t    [RD_TRANSFERS-1:0] rd_first;
  dma_len_t [RD_TRANSFERS-1:0] rd_beats;
  logic                        rd_tail;
  dma_len_t                    rd_beat;
  logic                        rd_fail;
  logic                        rd_push;
  logic                        rd_pop;
  logic                        req_ring;
  slot_t                       req_first;
  slot_t                       req_count;
  logic                        req_base;
  logic     [       TAG_W-1:0] beat_tag;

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

  // Address bit 17 tells the rings apart, and neither base has a bit below
  // the slot index, so the address splits without a subtraction.
  assign req_ring  = desc_rd.req_addr[ENC_BIT];
  assign req_first = desc_rd.req_addr[SLOT_LSB+:RING_LOG];
  assign req_count = slot_t'(desc_rd.req_len >> DESC_ALIGN_W);
  assign req_base  = desc_rd.req_addr[ADDR_W-1:SLOT_LSB+RING_LOG] ==
      (req_ring ? ENC_BASE[ADDR_W-1:SLOT_LSB+RING_LOG] : DEC_BASE[ADDR_W-1:SLOT_LSB+RING_LOG]);
  assign beat_slot = (rd_first[rd_head] + slot_t'(rd_beat >> 2)) & ring_mask[rd_ring[rd_head]];
  assign beat_tag  = tag_of(kind[rd_ring[rd_head]][beat_slot],
                            generation[rd_ring[rd_head]][beat_slot], rd_ring[rd_head], beat_slot);
  assign desc_rd.data = rd_beat[1:0] == '0 ?
      first_beat(rd_ring[rd_head], kind[rd_ring[rd_head]][beat_slot], beat_tag) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= '0;
      rd_head <= 1'b0;
      rd_tail <= 1'b0;
      rd_beat <= '0;
    end else begin
      if (rd_push) begin
        rd_open[rd_tail]  <= 1'b1;
        rd_ring[rd_tail]  <= req_ring;
        rd_first[rd_tail] <= req_first;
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
  // Job queue
  // ===========================================================================
  // The paths take job tokens when they are ready and return none, so the
  // completion unit stays idle and drops out of the model.
  assign dec_job.ready       = calm || path_ready[RING_DEC];
  assign enc_job.ready       = calm || path_ready[RING_ENC];
  assign dec_done.valid      = 1'b0;
  assign dec_done.job        = '0;
  assign enc_done.valid      = 1'b0;
  assign enc_done.job        = '0;
  assign cpl_wr.req_ready    = 1'b0;
  assign cpl_wr.data_ready   = 1'b0;
  assign cpl_wr.rsp_valid    = 1'b0;
  assign cpl_wr.rsp_err      = 1'b0;
  assign cpl_wr.rsp_resp     = RESP_OKAY;

  ptd_job_queue #(
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .BURST_DESCS  (BURST_DESCS),
      .TRANSFERS    (RD_TRANSFERS),
      .DEC_CHECKERS (CHECKERS),
      .ENC_CHECKERS (CHECKERS),
      .CPL_SLOTS    (2),
      .CPL_BURST    (2),
      .CPL_TRANSFERS(2)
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
  // Consumed descriptors
  // ===========================================================================
  // A descriptor is consumed when CONS steps past it and leaves when its job
  // token is taken. Each ring keeps its consumed descriptors in order, with
  // what the token must say. A BASE or SIZE write moves CONS to zero without
  // consuming anything.
  typedef struct packed {
    slot_t index;
    logic  flip;
    logic  failed;
  } open_t;

  slot_t [RINGS-1:0]               cons_last;
  slot_t [RINGS-1:0]               cons_step;
  logic  [RINGS-1:0]               reset_seen;
  logic  [RINGS-1:0]               consume;
  open_t [RINGS-1:0][OPEN_CAP-1:0] open;
  logic  [RINGS-1:0][  OPEN_W-1:0] open_count;
  open_t [RINGS-1:0]               open_head;
  logic  [RINGS-1:0]               token;
  job_t  [RINGS-1:0]               token_job;
  logic  [RINGS-1:0]               release_job;

  always_comb begin
    token[RING_DEC]     = dec_job.valid && dec_job.ready;
    token[RING_ENC]     = enc_job.valid && enc_job.ready;
    token_job[RING_DEC] = dec_job.job;
    token_job[RING_ENC] = enc_job.job;
    for (int ring = 0; ring < RINGS; ring++) begin
      cons_step[ring]   = (cons[ring] - cons_last[ring]) & ring_mask[ring];
      consume[ring]     = !reset_seen[ring] && cons_step[ring] != '0;
      open_head[ring]   = open[ring][0];
      release_job[ring] = token[ring] && open_count[ring] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons_last  <= '0;
      reset_seen <= '0;
      open_count <= '0;
    end else begin
      cons_last  <= cons;
      reset_seen <= ring_reset;
      for (int ring = 0; ring < RINGS; ring++) begin
        automatic logic [OPEN_W-1:0] kept = open_count[ring] - OPEN_W'(release_job[ring]);
        automatic logic push = consume[ring] && kept < OPEN_W'(OPEN_CAP);
        if (release_job[ring]) begin
          for (int entry = 0; entry < OPEN_CAP - 1; entry++) begin
            open[ring][entry] <= open[ring][entry+1];
          end
        end
        if (push) begin
          open[ring][kept] <= '{
              index: cons_last[ring],
              flip: generation[ring][cons_last[ring]],
              failed: fetch_failed[ring][cons_last[ring]]
          };
        end
        open_count[ring] <= kept + OPEN_W'(push);
      end
    end
  end

  // ===========================================================================
  // Expected outcome
  // ===========================================================================
  // A failed read beat of the descriptor allows FETCH_ERR, and such a token
  // carries no tag. Otherwise the token carries its descriptor's tag, and
  // the status and failing field are those of the kind in the tag.
  function automatic logic outcome_right(input open_t job, input job_t token);
    status_e    expect_status;
    logic [7:0] expect_field;
    unique case (token.tag[TAG_W-1-:2])
      KIND_GOOD: begin
        expect_status = ST_OK;
        expect_field  = 8'(FLD_NONE);
      end
      KIND_BAD_K: begin
        expect_status = ST_BAD_FIELD;
        expect_field  = 8'(FLD_K);
      end
      KIND_BAD_QPP: begin
        expect_status = ST_BAD_FIELD;
        expect_field  = 8'(FLD_QPP);
      end
      default: begin
        expect_status = ST_BAD_FIELD;
        expect_field  = 8'(FLD_E);
      end
    endcase
    return (token.status == expect_status && token.err_field == expect_field) ||
        (token.status == ST_FETCH_ERR && job.failed);
  endfunction

  function automatic logic tag_right(input logic ring, input open_t job, input job_t token);
    return token.status == ST_FETCH_ERR ||
        token.tag == 32'(tag_of(token.tag[TAG_W-1-:2], job.flip, ring, job.index));
  endfunction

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
      pending += 8'(open_count[ring]) + 8'((prod[ring] - cons_last[ring]) & ring_mask[ring]);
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
  slot_t read_offset;
  slot_t read_window;

  assign read_offset = (req_first - cons[req_ring]) & ring_mask[req_ring];
  assign read_window = (prod[req_ring] - cons[req_ring]) & ring_mask[req_ring];

  always_ff @(posedge clk) begin
    if (rst_n && rd_push) begin
      a_read_window : assert (req_base && req_count != '0 &&
                              read_offset + req_count <= read_window);
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_cons_step : assert (reset_seen[ring] || cons_step[ring] == '0 ||
                              cons_step[ring] == slot_t'(1));
        a_cons_range : assert (regs.ring_cons[ring] == ring_idx_t'(cons[ring]) &&
                               (cons[ring] & ~ring_mask[ring]) == '0);
        if (consume[ring]) begin
          a_cons_bound : assert (((prod_last[ring] - cons_last[ring]) & ring_mask[ring]) != '0);
        end
        a_open_bound : assert (open_count[ring] <= OPEN_W'(OPEN_MAX));
        if (token[ring]) begin
          a_job_consumed : assert (open_count[ring] != '0);
          a_job_order : assert (token_job[ring].ring == ring_e'(ring) &&
                                token_job[ring].ring_index == ring_idx_t'(open_head[ring].index));
          a_job_status : assert (outcome_right(open_head[ring], token_job[ring]));
          a_job_tag : assert (tag_right(ring[0], open_head[ring], token_job[ring]));
        end
        if (LIVE && calm_cycles != '0 && calm_cycles == drain_limit) begin
          a_drained : assert (open_count[ring] == '0 && cons[ring] == prod[ring]);
        end
      end
    end
  end

endmodule
