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
    input logic [1:0][     RING_LOG-1:0]      doorbell_step,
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
  logic       calm;
  logic [7:0] calm_cycles;

  ptd_formal_calm #(
      .LIVE   (LIVE),
      .CALM_BY(CALM_BY)
  ) u_calm (
      .clk        (clk),
      .quiet      (quiet),
      .rst_n      (rst_n),
      .calm       (calm),
      .calm_cycles(calm_cycles)
  );

  ptd_csr_if regs ();
  ptd_dma_rd_if desc_rd ();
  ptd_dma_wr_if cpl_wr ();
  ptd_job_if dec_job ();
  ptd_job_if dec_done ();
  ptd_job_if enc_job ();
  ptd_job_if enc_done ();
  logic                                          irq;

  // ===========================================================================
  // Descriptor rings in memory
  // ===========================================================================
  // Software writes a slot's descriptor, of a free kind, as it rings the
  // doorbell past it, and flips the slot's generation bit. The tag carries
  // the kind, the generation bit, the ring and the slot. A slot from CONS to
  // PROD - 1 is left alone.
  logic  [       RINGS-1:0][DESC_SLOTS-1:0][1:0] kind;
  logic  [       RINGS-1:0][DESC_SLOTS-1:0]      generation;
  logic  [       RINGS-1:0][DESC_SLOTS-1:0]      fetch_failed;
  logic  [       RINGS-1:0]                      short_ring;
  logic  [       RINGS-1:0]                      enable;
  slot_t [       RINGS-1:0]                      prod;
  slot_t [       RINGS-1:0]                      prod_last;
  slot_t [       RINGS-1:0]                      ring_mask;
  slot_t [       RINGS-1:0]                      cons;
  slot_t [       RINGS-1:0]                      room;
  logic  [       RINGS-1:0]                      ring_call;
  logic  [       RINGS-1:0]                      ring_reset;

  // head transfer of the read model below
  logic                                          rd_head;
  logic  [RD_TRANSFERS-1:0]                      rd_ring;
  slot_t                                         beat_slot;

  // The register file commits one write per cycle
  logic  [             5:0]                      write;
  logic                                          write_one;

  assign write     = {doorbell, enable_flip, ring_config};
  assign write_one = !calm && (write & (write - 1'b1)) == '0;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring] = short_ring[ring] ? slot_t'(1) : '1;
      cons[ring] = slot_t'(regs.ring_cons[ring]);
      room[ring] = ring_mask[ring] - ((prod[ring] - cons[ring]) & ring_mask[ring]);
      ring_reset[ring] = write_one && ring_config[ring] && !enable[ring] && !regs.ring_active[ring];
      ring_call[ring] = write_one && doorbell[ring] && doorbell_step[ring] != '0 &&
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

  assign rd_fail = !calm && desc_data_err;
  assign desc_rd.req_ready = !rd_open[rd_tail] && (calm || desc_req_ready);
  assign desc_rd.data_valid = rd_open[rd_head] && (calm || desc_data_valid);
  assign desc_rd.data_err = desc_rd.data_valid && rd_fail;
  assign desc_rd.data_resp = desc_rd.data_err ? (desc_data_slverr ? RESP_SLVERR : RESP_DECERR)
                                               : RESP_OKAY;
  assign desc_rd.data_last = rd_fail || rd_beat == rd_beats[rd_head] - 1'b1;
  assign desc_rd.data_bytes = rd_fail ? '0 : (BEAT_OFS_W + 1)'(BEAT_BYTES);
  assign rd_push = desc_rd.req_valid && desc_rd.req_ready;
  assign rd_pop = desc_rd.data_valid && desc_rd.data_ready && desc_rd.data_last;

  // Address bit 17 tells the rings apart, and neither base has a bit below
  // the slot index, so the address splits without a subtraction.
  assign req_ring = desc_rd.req_addr[ENC_BIT];
  assign req_first = desc_rd.req_addr[SLOT_LSB+:RING_LOG];
  assign req_count = slot_t'(desc_rd.req_len >> DESC_ALIGN_W);
  assign req_base = desc_rd.req_addr[ADDR_W-1:SLOT_LSB+RING_LOG] ==
      (req_ring ? ENC_BASE[ADDR_W-1:SLOT_LSB+RING_LOG] : DEC_BASE[ADDR_W-1:SLOT_LSB+RING_LOG]);
  assign beat_slot = (rd_first[rd_head] + slot_t'(rd_beat >> 2)) & ring_mask[rd_ring[rd_head]];
  assign beat_tag = tag_of(
      kind[rd_ring[rd_head]][beat_slot],
      generation[rd_ring[rd_head]][beat_slot],
      rd_ring[rd_head],
      beat_slot
  );
  assign desc_rd.data = rd_beat[1:0] == '0 ? first_beat(
      rd_ring[rd_head], kind[rd_ring[rd_head]][beat_slot], beat_tag
  ) : '0;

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
  assign dec_job.ready     = calm || path_ready[RING_DEC];
  assign enc_job.ready     = calm || path_ready[RING_ENC];
  assign dec_done.valid    = 1'b0;
  assign dec_done.job      = '0;
  assign enc_done.valid    = 1'b0;
  assign enc_done.job      = '0;
  assign cpl_wr.req_ready  = 1'b0;
  assign cpl_wr.data_ready = 1'b0;
  assign cpl_wr.rsp_valid  = 1'b0;
  assign cpl_wr.rsp_err    = 1'b0;
  assign cpl_wr.rsp_resp   = RESP_OKAY;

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
  function automatic logic outcome_right(input open_t job, input job_t issued);
    status_e    expect_status;
    logic [7:0] expect_field;
    unique case (issued.tag[TAG_W-1-:2])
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
    return (issued.status == expect_status && issued.err_field == expect_field) ||
        (issued.status == ST_FETCH_ERR && job.failed);
  endfunction

  function automatic logic tag_right(input logic ring, input open_t job, input job_t issued);
    return issued.status == ST_FETCH_ERR ||
        issued.tag == 32'(tag_of(issued.tag[TAG_W-1-:2], job.flip, ring, job.index));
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
      pending += 8'(open_count[ring]) +
          8'(slot_t'((prod[ring] - cons_last[ring]) & ring_mask[ring]));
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
      a_read_window :
      assert (req_base && req_count != '0 && read_offset + req_count <= read_window);
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_cons_step :
        assert (reset_seen[ring] || cons_step[ring] == '0 || cons_step[ring] == slot_t'(1));
        a_cons_range :
        assert (regs.ring_cons[ring] == ring_idx_t'(cons[ring]) &&
                (cons[ring] & ~ring_mask[ring]) == '0);
        if (consume[ring]) begin
          a_cons_bound : assert (((prod_last[ring] - cons_last[ring]) & ring_mask[ring]) != '0);
        end
        a_open_bound : assert (open_count[ring] <= OPEN_W'(OPEN_MAX));
        if (token[ring]) begin
          a_job_consumed : assert (open_count[ring] != '0);
          a_job_order :
          assert (token_job[ring].ring == ring_e'(ring) &&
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

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================
  // The properties above are proven by k-induction. The invariants below tie
  // the design's own state to the models of this harness, so that the
  // induction step cannot start from a state the design never reaches.
  localparam int unsigned ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned ENTRY_FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(BURST_DESCS + 1);
  localparam int unsigned ROOM_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned XFER_BEATS_W = $clog2(BURST_DESCS * DESC_BEATS);
  localparam int unsigned XFER_SLOT_W = $clog2(RD_TRANSFERS);
  localparam int unsigned XFER_FILL_W = $clog2(RD_TRANSFERS + 1);
  localparam int unsigned HELD_W = $clog2(QUEUE_DEPTH + 2 * CHECKERS + 2);
  localparam int unsigned ROWS = QUEUE_DEPTH * DESC_BEATS;
  localparam logic [1:0] CHECK_IDLE = 2'd0;
  localparam logic [1:0] CHECK_TEST = 2'd1;
  localparam logic [1:0] CHECK_QPP = 2'd2;
  localparam logic [1:0] CHECK_DONE = 2'd3;

  typedef struct packed {
    ring_e              ring;
    ring_idx_t          first;
    logic [COUNT_W-1:0] count;
    logic               drop;
  } transfer_t;

  // ===========================================================================
  // Expected contents
  // ===========================================================================
  function automatic logic [1:0] sort_of(input beat_t beat);
    return beat[DESC_TAG*8+TAG_W-1-:2];
  endfunction

  // The kind is taken from the beat itself, so only the tag's slot and flip
  // and the shape of the descriptor are checked
  function automatic logic beat_right(input logic ring, input beat_t beat, input open_t job);
    logic [1:0] sort;
    sort = sort_of(beat);
    return beat == first_beat(ring, sort, tag_of(sort, job.flip, ring, job.index));
  endfunction

  // Checker job register after capture
  function automatic job_t fetched_job(input logic ring, input logic [1:0] sort, input open_t job);
    job_t fetched;
    fetched              = '0;
    fetched.ring         = ring_e'(ring);
    fetched.ring_index   = ring_idx_t'(job.index);
    fetched.tag          = 32'(tag_of(sort, job.flip, ring, job.index));
    fetched.op           = ring ? OP_ENCODE : OP_DECODE;
    fetched.k            = (sort == KIND_BAD_K) ? '0 : K_W'(40);
    fetched.windows      = WIN_COUNT_W'(1);
    fetched.memory       = 2'd3;
    fetched.ilv_mode     = ILV_QPP;
    fetched.poly_fb      = 4'b1011;
    fetched.poly_ff      = 4'b1101;
    fetched.f1           = (sort == KIND_BAD_QPP) ? K_W'(2) : K_W'(3);
    fetched.f2           = K_W'(10);
    fetched.e            = (sort == KIND_BAD_E) ? '0 : E_W'(120);
    fetched.punct_mask   = MASK_W'(1);
    fetched.punct_period = PERIOD_W'(1);
    fetched.half_limit   = HALF_W'(8);
    return fetched;
  endfunction

  // Checker job register with its result
  function automatic job_t checked_job(input logic ring, input logic [1:0] sort, input open_t job);
    job_t checked;
    checked = fetched_job(ring, sort, job);
    unique case (sort)
      KIND_GOOD: begin
        checked.status    = ST_OK;
        checked.err_field = 8'(FLD_NONE);
      end
      KIND_BAD_K: begin
        checked.status    = ST_BAD_FIELD;
        checked.err_field = 8'(FLD_K);
      end
      KIND_BAD_QPP: begin
        checked.status    = ST_BAD_FIELD;
        checked.err_field = 8'(FLD_QPP);
      end
      default: begin
        checked.status    = ST_BAD_FIELD;
        checked.err_field = 8'(FLD_E);
      end
    endcase
    return checked;
  endfunction

  function automatic job_t failed_job(input logic ring, input open_t job, input logic [1:0] resp);
    job_t failed;
    failed            = '0;
    failed.ring       = ring_e'(ring);
    failed.ring_index = ring_idx_t'(job.index);
    failed.status     = ST_FETCH_ERR;
    failed.err_field  = {2'b00, resp, XFER_DESC};
    return failed;
  endfunction

  // ===========================================================================
  // Design state
  // ===========================================================================
  ring_idx_t [       RINGS-1:0]                   fetch_index;
  logic      [       RINGS-1:0][      ROOM_W-1:0] reserved;
  transfer_t [RD_TRANSFERS-1:0]                   transfer;
  logic      [RD_TRANSFERS-1:0]                   transfer_live;
  logic      [ XFER_SLOT_W-1:0]                   xfer_head;
  logic      [ XFER_SLOT_W-1:0]                   xfer_tail;
  logic      [ XFER_FILL_W-1:0]                   xfer_fill;
  logic                                           req_pending;
  logic      [XFER_BEATS_W-1:0]                   xfer_beats;
  ring_idx_t                                      push_index;
  ring_idx_t [       RINGS-1:0]                   fetch_mask;

  ring_idx_t [       RINGS-1:0][ QUEUE_DEPTH-1:0] entry_index;
  logic      [       RINGS-1:0][ QUEUE_DEPTH-1:0] entry_err;
  logic      [       RINGS-1:0][     ENTRY_W-1:0] entry_head;
  logic      [       RINGS-1:0][     ENTRY_W-1:0] entry_tail;
  logic      [       RINGS-1:0][ENTRY_FILL_W-1:0] entry_fill;
  beat_t     [       RINGS-1:0][        ROWS-1:0] queue_row;
  logic      [       RINGS-1:0]                   reading;
  logic      [       RINGS-1:0][      BEAT_W-1:0] read_beat;
  logic      [       RINGS-1:0]                   capture;
  logic      [       RINGS-1:0][      BEAT_W-1:0] capture_beat;
  logic      [       RINGS-1:0]                   capture_last;
  beat_t     [       RINGS-1:0]                   row_data;
  beat_t     [       RINGS-1:0][  DESC_BEATS-1:0] assembly;
  logic      [       RINGS-1:0]                   assembly_valid;
  ring_idx_t [       RINGS-1:0]                   assembly_index;
  logic      [       RINGS-1:0]                   assembly_err;
  logic      [       RINGS-1:0]                   issue_pick;
  logic      [       RINGS-1:0]                   retire_pick;
  logic      [       RINGS-1:0][      HELD_W-1:0] checking;
  logic      [       RINGS-1:0][      HELD_W-1:0] held;

  logic      [       RINGS-1:0][             1:0] check_state;
  job_t      [       RINGS-1:0]                   check_job;
  logic      [       RINGS-1:0]                   products_right;
  logic      [       RINGS-1:0]                   fields_right;
  logic      [       RINGS-1:0]                   fails_right;
  logic      [       RINGS-1:0]                   qpp_wanted;
  logic      [       RINGS-1:0]                   qpp_busy;
  logic      [       RINGS-1:0]                   qpp_result;

  assign fetch_index   = dut.u_fetch.fetch_index;
  assign reserved      = dut.u_fetch.reserved;
  assign transfer      = dut.u_fetch.transfer;
  assign transfer_live = dut.u_fetch.transfer_live;
  assign xfer_head     = dut.u_fetch.head;
  assign xfer_tail     = dut.u_fetch.tail;
  assign xfer_fill     = dut.u_fetch.fill;
  assign req_pending   = dut.u_fetch.req_pending;
  assign xfer_beats    = dut.u_fetch.beats;
  assign push_index    = dut.u_fetch.push_index;
  assign fetch_mask    = dut.u_fetch.size_mask;

  // The two ring instances differ only in name
  `define PTD_JQ_RING_STATE(RING, UNIT) \
  assign entry_index[RING]    = dut.UNIT.entry_index; \
  assign entry_err[RING]      = dut.UNIT.entry_err; \
  assign entry_head[RING]     = dut.UNIT.entry_head; \
  assign entry_tail[RING]     = dut.UNIT.entry_tail; \
  assign entry_fill[RING]     = dut.UNIT.entry_fill; \
  assign reading[RING]        = dut.UNIT.reading; \
  assign read_beat[RING]      = dut.UNIT.read_beat; \
  assign capture[RING]        = dut.UNIT.capture; \
  assign capture_beat[RING]   = dut.UNIT.capture_beat; \
  assign capture_last[RING]   = dut.UNIT.capture_last; \
  assign row_data[RING]       = dut.UNIT.row_data; \
  assign assembly[RING]       = dut.UNIT.assembly; \
  assign assembly_valid[RING] = dut.UNIT.assembly_valid; \
  assign assembly_index[RING] = dut.UNIT.assembly_index; \
  assign assembly_err[RING]   = dut.UNIT.assembly_err; \
  assign issue_pick[RING]     = dut.UNIT.issue_pick; \
  assign retire_pick[RING]    = dut.UNIT.retire_pick; \
  assign checking[RING]       = dut.UNIT.checking; \
  assign held[RING]           = dut.UNIT.held; \
  for (genvar row = 0; row < ROWS; row++) begin : g_``UNIT``_row \
    assign queue_row[RING][row] = dut.UNIT.u_queue_ram.mem[row]; \
  end \
  assign check_state[RING] = dut.UNIT.g_check[0].u_check.state; \
  assign check_job[RING]   = dut.UNIT.g_check[0].u_check.job; \
  assign qpp_wanted[RING]  = dut.UNIT.g_check[0].u_check.qpp_wanted; \
  assign qpp_busy[RING]    = dut.UNIT.g_check[0].u_check.u_qpp.busy; \
  assign qpp_result[RING]  = dut.UNIT.g_check[0].u_check.u_qpp.result; \
  assign products_right[RING] = \
      dut.UNIT.g_check[0].u_check.k_times_20 == (K_W + 5)'(check_job[RING].k) * 20 && \
      dut.UNIT.g_check[0].u_check.e_times_19 == (E_W + 5)'(check_job[RING].e) * 19 && \
      dut.UNIT.g_check[0].u_check.k_times_5 == (K_W + 3)'(check_job[RING].k) * 5 && \
      dut.UNIT.g_check[0].u_check.ncb == ncb_of(check_job[RING].k, check_job[RING].memory); \
  assign fields_right[RING] = dut.UNIT.g_check[0].u_check.job_addr_fits == '1 && \
      dut.UNIT.g_check[0].u_check.job_scale_fits; \
  assign fails_right[RING] = \
      dut.UNIT.g_check[0].u_check.fail_reg == dut.UNIT.g_check[0].u_check.fail && \
      dut.UNIT.g_check[0].u_check.unsupported_reg == dut.UNIT.g_check[0].u_check.unsupported && \
      qpp_wanted[RING] == (dut.UNIT.g_check[0].u_check.fail[FLD_ILV_MODE:1] == '0 && \
                           check_job[RING].ilv_mode == ILV_QPP && \
                           dut.UNIT.g_check[0].u_check.qpp_range);

  `PTD_JQ_RING_STATE(0, u_dec_ring)
  `PTD_JQ_RING_STATE(1, u_enc_ring)
  `undef PTD_JQ_RING_STATE

  // ===========================================================================
  // Consumed descriptors by stage
  // ===========================================================================
  // Oldest first, the consumed descriptors of a ring sit in its checker, in
  // the assembly register and in the prefetch queue from its head. The one
  // pushed last cycle is not in the open list yet and is read from the ring
  // model at the old CONS.
  open_t [RINGS-1:0][OPEN_CAP-1:0] line;
  logic  [RINGS-1:0]               in_check;
  logic  [RINGS-1:0]               in_stage;
  logic  [RINGS-1:0][  OPEN_W-1:0] stage_line;
  logic  [RINGS-1:0]               rows_blank;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      in_check[ring]   = check_state[ring] != CHECK_IDLE;
      in_stage[ring]   = (capture[ring] && capture_last[ring]) || assembly_valid[ring];
      stage_line[ring] = OPEN_W'(in_check[ring]);
      for (int position = 0; position < OPEN_CAP; position++) begin
        line[ring][position] = OPEN_W'(position) < open_count[ring] ? open[ring][position] : '{
            index: cons_last[ring],
            flip: generation[ring][cons_last[ring]],
            failed: fetch_failed[ring][cons_last[ring]]
        };
      end
      rows_blank[ring] = 1'b1;
      for (int row = 0; row < ROWS; row++) begin
        if (row % DESC_BEATS != 0 && queue_row[ring][row] != '0) rows_blank[ring] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Transfers by ring
  // ===========================================================================
  // Live transfers of a ring that are not dropped read on from CONS, each
  // from where the one before it ends. Dropped ones still hold their room in
  // the prefetch queue until they end.
  transfer_t                    current;
  transfer_t                    next_transfer;
  transfer_t                    newest;
  logic      [ XFER_FILL_W-1:0] requested;
  logic      [     COUNT_W-1:0] pushed;
  ring_idx_t [       RINGS-1:0] ahead;
  ring_idx_t [       RINGS-1:0] claimed;
  ring_idx_t [RD_TRANSFERS-1:0] chain_offset;
  ring_idx_t [       RINGS-1:0] size_mask;
  slot_t     [       RINGS-1:0] window;

  always_comb begin
    current       = transfer[xfer_head];
    next_transfer = transfer[xfer_head+1'b1];
    newest        = transfer[xfer_tail-1'b1];
    requested     = xfer_fill - XFER_FILL_W'(req_pending);
    pushed        = COUNT_W'(xfer_beats >> BEAT_W);
    ahead         = '0;
    claimed       = '0;
    chain_offset  = '0;

    for (int ring = 0; ring < RINGS; ring++) begin
      size_mask[ring] = ring_idx_t'(ring_mask[ring]);
      window[ring]    = (prod[ring] - cons[ring]) & ring_mask[ring];
    end

    for (int position = 0; position < RD_TRANSFERS; position++) begin
      automatic logic [XFER_SLOT_W-1:0] slot = xfer_head + XFER_SLOT_W'(position);
      automatic int ring = int'(transfer[slot].ring);
      if (XFER_FILL_W'(position) < xfer_fill) begin
        claimed[ring] = claimed[ring] + ring_idx_t'(transfer[slot].count);
        if (position == 0 && !transfer[slot].drop) begin
          claimed[ring] = claimed[ring] - ring_idx_t'(pushed);
          ahead[ring]   = ahead[ring] - ring_idx_t'(pushed);
        end
        if (!transfer[slot].drop) begin
          chain_offset[slot] = ahead[ring];
          ahead[ring] = ahead[ring] + ring_idx_t'(transfer[slot].count);
        end
      end
    end
  end

  // ===========================================================================
  // Transfer FIFO and read model
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_xfer_fifo :
      assert (xfer_fill <= XFER_FILL_W'(RD_TRANSFERS) &&
              xfer_tail == xfer_head + XFER_SLOT_W'(xfer_fill) &&
              transfer_live == (xfer_fill == '0 ? '0 : xfer_fill == 2'd2 ? '1 :
                                2'b01 << xfer_head) &&
              (!req_pending || xfer_fill != '0));
      a_xfer_drop :
      assert (xfer_fill != 2'd2 || current.ring != next_transfer.ring ||
              current.drop || !next_transfer.drop);
      a_xfer_beats :
      assert (requested == '0 ? xfer_beats == '0 :
          32'(xfer_beats) < (XFER_BEATS_W + 1)'(current.count) * DESC_BEATS);

      a_read_model :
      assert (rd_open == (requested == '0 ? '0 : requested == 2'd2 ? '1 :
                          2'b01 << rd_head) &&
              rd_tail == rd_head + 1'(requested) &&
              rd_beat == dma_len_t'(xfer_beats));
      a_read_order :
      assert (
          (!rd_open[rd_head] || (rd_ring[rd_head] == current.ring &&
                                 rd_first[rd_head] == slot_t'(current.first) &&
                                 32'(rd_beats[rd_head]) ==
                                 dma_len_t'(current.count) * DESC_BEATS)) &&
          (!rd_open[!rd_head] || (rd_ring[!rd_head] == next_transfer.ring &&
                                  rd_first[!rd_head] == slot_t'(next_transfer.first) &&
                                  32'(rd_beats[!rd_head]) ==
                                  dma_len_t'(next_transfer.count) * DESC_BEATS)));
      if (req_pending) begin
        a_read_request :
        assert (
            desc_rd.req_addr == regs.ring_base[newest.ring] +
                                ADDR_W'({newest.first, DESC_ALIGN_W'(0)}) &&
            desc_rd.req_len == DMA_LEN_W'({newest.count, DESC_ALIGN_W'(0)}) &&
            req_count != '0 && read_offset + req_count <= read_window);
      end
    end
  end

  for (genvar slot = 0; slot < RD_TRANSFERS; slot++) begin : g_transfer
    always_ff @(posedge clk) begin
      if (rst_n && transfer_live[slot]) begin
        a_xfer_range :
        assert (
            transfer[slot].count != '0 && transfer[slot].count <= COUNT_W'(BURST_DESCS) &&
            (transfer[slot].first & ~size_mask[transfer[slot].ring]) == '0 &&
            (RING_IDX_W + 1)'(transfer[slot].first) + (RING_IDX_W + 1)'(transfer[slot].count) <=
            (RING_IDX_W + 1)'(size_mask[transfer[slot].ring]) + 1'b1);
        if (!transfer[slot].drop) begin
          a_xfer_chain :
          assert (((transfer[slot].first - regs.ring_cons[transfer[slot].ring]) &
                   size_mask[transfer[slot].ring]) ==
                  (chain_offset[slot] & size_mask[transfer[slot].ring]));
        end
      end
    end
  end

  // ===========================================================================
  // Rings, queues and checkers
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_invariant
    open_t       oldest;
    open_t       staged;
    logic  [1:0] check_sort;
    logic        done_checked;
    logic        done_failed;

    assign oldest = line[ring][0];
    assign staged = line[ring][stage_line[ring]];
    assign check_sort = check_job[ring].tag[TAG_W-1-:2];

    // checker result of a fetched and of a failed descriptor
    assign done_checked = check_job[ring] == checked_job(ring[0], check_sort, oldest);
    assign done_failed = oldest.failed && check_job[ring] == failed_job(
        ring[0], oldest, check_job[ring].err_field[5:4]
    );

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_fetch_ahead :
        assert ((fetch_index[ring] & ~size_mask[ring]) == '0 &&
                ((fetch_index[ring] - regs.ring_cons[ring]) & size_mask[ring]) ==
                (ahead[ring] & size_mask[ring]) &&
                ahead[ring] <= ring_idx_t'(window[ring]));
        a_reserved :
        assert (reserved[ring] <= ROOM_W'(QUEUE_DEPTH) &&
                ring_idx_t'(reserved[ring]) ==
                ring_idx_t'(entry_fill[ring]) + claimed[ring]);
        if (reset_seen[ring]) begin
          a_reset_seen : assert (regs.ring_cons[ring] == '0 && fetch_index[ring] == '0);
        end
        if (enable[ring] || regs.ring_active[ring]) begin
          a_fetch_mask : assert (fetch_mask[ring] == size_mask[ring]);
        end

        a_queue_fill :
        assert (entry_fill[ring] <= ENTRY_FILL_W'(QUEUE_DEPTH) &&
                entry_tail[ring] == entry_head[ring] + ENTRY_W'(entry_fill[ring]));
        a_reader :
        assert (
            (!reading[ring] || entry_fill[ring] != '0) &&
            (!reading[ring] || !entry_err[ring][entry_head[ring]] || read_beat[ring] == '0) &&
            (!capture_last[ring] || (capture[ring] && !reading[ring])) &&
            (!capture[ring] || capture_last[ring] ||
             (reading[ring] && read_beat[ring] == capture_beat[ring] + 1'b1)) &&
            (!assembly_valid[ring] || (!reading[ring] && !capture[ring])) &&
            (!reading[ring] || read_beat[ring] == '0 ||
             (assembly_index[ring] == entry_index[ring][entry_head[ring]] && !assembly_err[ring])));
        a_row_read : assert (!capture[ring] || capture_beat[ring] == '0 || row_data[ring] == '0);

        a_check_count :
        assert (checking[ring] == HELD_W'(in_check[ring]) &&
                issue_pick[ring] == '0 && retire_pick[ring] == '0);
        a_held :
        assert (held[ring] == HELD_W'(open_count[ring]) + HELD_W'(consume[ring]) &&
                held[ring] == HELD_W'(entry_fill[ring]) + HELD_W'(in_stage[ring]) +
                checking[ring]);
      end
    end

    // These rows and registers have no reset, so the invariant holds through
    // reset as well
    always_ff @(posedge clk) begin
      a_row_blank : assert (rows_blank[ring] && assembly[ring][DESC_BEATS-1:1] == '0);
    end

    // prefetch queue entries
    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      logic  [ENTRY_W-1:0] slot;
      open_t               owner;

      assign slot  = entry_head[ring] + ENTRY_W'(entry);
      assign owner = line[ring][stage_line[ring]+OPEN_W'(in_stage[ring])+OPEN_W'(entry)];

      always_ff @(posedge clk) begin
        if (rst_n && ENTRY_FILL_W'(entry) < entry_fill[ring]) begin
          a_queue_index :
          assert (entry_index[ring][slot] == ring_idx_t'(owner.index) &&
                  (!entry_err[ring][slot] || owner.failed));
          if (!entry_err[ring][slot]) begin
            a_queue_row : assert (beat_right(ring[0], queue_row[ring][slot*DESC_BEATS], owner));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      // descriptor being written
      if (rst_n && requested != '0 && current.ring == ring_e'(ring) && !current.drop) begin
        a_push_room : assert (entry_fill[ring] < ENTRY_FILL_W'(QUEUE_DEPTH));
        if (xfer_beats[BEAT_W-1:0] != '0) begin
          a_push_row :
          assert (beat_right(
              ring[0],
              queue_row[ring][entry_tail[ring]*DESC_BEATS],
              '{
                  index: slot_t'(push_index),
                  flip: generation[ring][slot_t'(push_index)],
                  failed: 1'b0
              }
          ));
        end
      end

      // assembly register
      if (rst_n && capture[ring] && capture_beat[ring] == '0 && !assembly_err[ring]) begin
        a_assembly_read : assert (beat_right(ring[0], row_data[ring], staged));
      end
      if (rst_n && ((capture[ring] && (capture_beat[ring] != '0 || capture_last[ring])) ||
                    assembly_valid[ring])) begin
        a_assembly_index :
        assert (
            assembly_index[ring] == ring_idx_t'(staged.index) &&
            (!assembly_err[ring] || staged.failed));
        if (!assembly_err[ring] && (capture_beat[ring] != '0 || assembly_valid[ring])) begin
          a_assembly_row : assert (beat_right(ring[0], assembly[ring][0], staged));
        end
      end

      // checker
      if (rst_n && in_check[ring]) begin
        a_check_index :
        assert (check_job[ring].ring_index == ring_idx_t'(oldest.index) &&
                (check_job[ring].status != ST_FETCH_ERR || oldest.failed));
      end
      if (rst_n && (check_state[ring] == CHECK_TEST || check_state[ring] == CHECK_QPP)) begin
        a_check_products : assert (products_right[ring]);
        a_check_job :
        assert (fields_right[ring] && check_job[ring] == fetched_job(ring[0], check_sort, oldest));
      end
      if (rst_n && check_state[ring] == CHECK_QPP) begin
        a_check_fails : assert (fails_right[ring]);
      end
      if (rst_n && check_state[ring] == CHECK_DONE) begin
        a_check_done : assert (done_checked || done_failed);
      end

      // QPP stub
      if (rst_n) begin
        a_qpp_stub :
        assert (!qpp_busy[ring] || (check_state[ring] == CHECK_QPP && qpp_wanted[ring]));
        if (check_state[ring] == CHECK_QPP && qpp_wanted[ring]) begin
          a_qpp_result :
          assert (qpp_result[ring] ==
                  (check_job[ring].k == K_W'(40) && check_job[ring].f1 == K_W'(3) &&
                   check_job[ring].f2 == K_W'(10)));
        end
      end
    end
  end

endmodule
