// =============================================================================
// ptd_siso_array.sv : eight SISO engines with their shared stores
// =============================================================================

module ptd_siso_array
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ptd_half_if.unit      half,
          ptd_siso_ctl_if.array ctl,
          ptd_llr_rd_if.decode  llr,
          ptd_ext_rd_if.dst     ext_rd,
          ptd_ext_wr_if.src     ext_wr
);

  typedef enum logic [1:0] {
    ARRAY_IDLE  = 2'd0,
    ARRAY_RUN   = 2'd1,
    ARRAY_CLEAR = 2'd2,
    ARRAY_FLUSH = 2'd3
  } array_state_e;

  // ===========================================================================
  // Active job
  // ===========================================================================
  logic    [WIN_COUNT_W-1:0] windows;
  logic    [            1:0] memory;
  logic    [     POLY_W-1:0] poly_fb;
  logic    [     POLY_W-1:0] poly_ff;
  logic    [            1:0] dec_shift;
  logic                      ch_half;
  k_t                        steps;
  subwin_t                   subwins;
  logic    [ PAIR_CNT_W-1:0] pairs;
  logic    [ PAIR_CNT_W-1:0] pairs_last;
  logic    [    ENGINES-1:0] engine_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows       <= WIN_COUNT_W'(ENGINES);
      memory        <= '0;
      poly_fb       <= '0;
      poly_ff       <= '0;
      dec_shift     <= '0;
      ch_half       <= 1'b0;
      steps         <= '0;
      subwins       <= '0;
      pairs         <= '0;
      pairs_last    <= '0;
      engine_active <= '0;
    end else if (half.job_switch) begin
      for (int w = 0; w < ENGINES; w++) begin
        engine_active[w] <= (w < 32'(ctl.windows));
      end
      ch_half    <= ctl.ch_half;
      windows    <= ctl.windows;
      memory     <= ctl.memory;
      poly_fb    <= ctl.poly_fb;
      poly_ff    <= ctl.poly_ff;
      dec_shift  <= ctl.dec_shift;
      steps      <= ctl.steps;
      subwins    <= ctl.subwins;
      pairs      <= ctl.pairs;
      pairs_last <= ctl.pairs - 1'b1;
    end
  end

  assign llr.half         = ch_half;
  assign llr.release_half = ctl.release_half;

  // ===========================================================================
  // Tail unit
  // ===========================================================================
  // The store presents the tail of llr.half, which moves at the switch, so the
  // tail is sampled two cycles later
  logic       [1:0] switch_delay;
  logic             tail_valid;
  state_vec_t [1:0] tail_beta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_delay <= '0;
    end else begin
      switch_delay <= {switch_delay[0], half.job_switch};
    end
  end

  ptd_array_tail u_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (switch_delay[1]),
      .memory   (memory),
      .fb_taps  (poly_fb[POLY_W-1:1]),
      .ff_taps  (poly_ff[POLY_W-1:1]),
      .dec_shift(dec_shift),
      .tail     (llr.tail),
      .valid    (tail_valid),
      .beta     (tail_beta)
  );

  // ===========================================================================
  // Engine signals
  // ===========================================================================
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);

  logic         [   ENGINES-1:0]                  engine_rst_n;
  logic         [   ENGINES-1:0]                  engine_start;
  logic         [   ENGINES-1:0]                  engine_busy;
  logic         [   ENGINES-1:0]                  engine_done;
  state_vec_t   [   ENGINES-1:0]                  alpha0;
  logic         [   ENGINES-1:0]                  bend_req;
  subwin_t      [   ENGINES-1:0]                  bend_idx;
  state_vec_t   [   ENGINES-1:0]                  bend_vec;
  logic         [   ENGINES-1:0]                  bstart_valid;
  subwin_t      [   ENGINES-1:0]                  bstart_idx;
  state_vec_t   [   ENGINES-1:0]                  bstart_vec;
  logic         [   ENGINES-1:0]                  aend_valid;
  state_vec_t   [   ENGINES-1:0]                  aend_vec;
  logic         [   ENGINES-1:0]                  out_valid;
  logic         [   ENGINES-1:0][1:0][   K_W-1:0] out_addr;
  ext_entry_t   [   ENGINES-1:0][1:0]             out_entry;
  logic         [   ENGINES-1:0][1:0][SOFT_W-1:0] out_soft;
  logic         [   ENGINES-1:0][1:0]             out_flip;
  logic         [   ENGINES-1:0]                  strobe_ok;

  // ===========================================================================
  // Half-iteration state
  // ===========================================================================
  array_state_e                                   state;
  array_state_e                                   state_next;
  logic                                           constituent;
  logic                                           first_half;
  logic                                           first_run;
  logic                                           edge_copy;
  logic         [PAIR_CNT_W-1:0]                  pairs_taken;
  logic                                           beats_done;
  logic                                           need_beat;
  logic                                           row_ok;
  logic                                           beat_take;
  logic                                           leave_row;
  logic                                           row_end;
  logic                                           flush_aged;
  logic         [   ENGINES-1:0]                  done_seen;
  logic                                           all_done;
  logic         [           1:0]                  slot_ready;
  logic         [           1:0]                  slot_ready_next;
  logic                                           run_start;
  logic                                           run_stop;

  // The engines see a registered enable, decided a cycle ahead from the beat
  // and write buffers. en_ctl is a private copy for the array control, and
  // the per-engine copies must not be merged by synthesis.
  logic                                           en_ctl;
  logic                                           en_next;
  logic         [   ENGINES-1:0]                  engine_en;

  assign run_start = half.half_start && (state == ARRAY_IDLE);
  assign run_stop = (state == ARRAY_RUN) && (state_next != ARRAY_RUN);
  assign beats_done = (pairs_taken == pairs);
  assign need_beat = (state == ARRAY_RUN) && !beats_done;
  assign row_ok = slot_ready[pairs_taken[PAIR_IN_ROW_W]];
  assign beat_take = en_ctl && need_beat;
  // Verible would write the & before a replication without its space
  // verilog_format: off
  assign all_done = &(done_seen | ~engine_active |
                      (engine_done & {ENGINES{en_ctl && (state == ARRAY_RUN)}}));
  // verilog_format: on
  assign row_end = beat_take && (pairs_taken[PAIR_IN_ROW_W-1:0] == '1);
  assign leave_row = row_end || (beat_take && (pairs_taken == pairs_last));

  // ===========================================================================
  // Beat buffer
  // ===========================================================================
  logic       [     SLOTS-1:0][LANES-1:0][K_W-1:0] beat_addr;
  ext_entry_t [     SLOTS-1:0][LANES-1:0]          beat_entry;
  logic                                            beat_push;
  logic                                            beat_head;
  logic                                            beat_tail;
  logic       [SLOT_CNT_W-1:0]                     beat_count;
  logic       [SLOT_CNT_W-1:0]                     beat_count_next;
  logic       [PAIR_CNT_W-1:0]                     pairs_accepted;

  assign ext_rd.ready = (state == ARRAY_RUN) && (pairs_accepted != pairs) &&
                        (beat_count != SLOT_CNT_W'(SLOTS));
  assign beat_push = ext_rd.valid && ext_rd.ready;
  assign beat_count_next = beat_count + SLOT_CNT_W'(beat_push) - SLOT_CNT_W'(beat_take);

  always_ff @(posedge clk) begin
    if (!rst_n || run_start || (state == ARRAY_CLEAR)) begin
      beat_head      <= 1'b0;
      beat_tail      <= 1'b0;
      beat_count     <= '0;
      pairs_accepted <= '0;
    end else begin
      beat_count <= beat_count_next;
      if (beat_push) begin
        beat_tail      <= !beat_tail;
        pairs_accepted <= pairs_accepted + 1'b1;
      end
      if (beat_take) beat_head <= !beat_head;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) begin
      beat_addr[beat_tail]  <= ext_rd.addr;
      beat_entry[beat_tail] <= ext_rd.entry;
    end
  end

  // ===========================================================================
  // Write buffer
  // ===========================================================================
  // All active engines run in step, so one take and one count serve every
  // lane. An output pair goes straight to ext_wr when the buffer is empty.
  logic       [     SLOTS-1:0][ LANES-1:0][   K_W-1:0] held_addr;
  ext_entry_t [     SLOTS-1:0][ LANES-1:0]             held_entry;
  logic       [     SLOTS-1:0][ LANES-1:0][SOFT_W-1:0] held_soft;
  logic                                                out_take;
  logic                                                held_push;
  logic                                                held_pop;
  logic                                                held_head;
  logic                                                held_tail;
  logic       [SLOT_CNT_W-1:0]                         held_count;
  logic       [SLOT_CNT_W-1:0]                         held_count_next;
  logic       [     LANES-1:0][   K_W-1:0]             take_addr;
  ext_entry_t [     LANES-1:0]                         take_entry;
  logic       [     LANES-1:0][SOFT_W-1:0]             take_soft;
  logic       [     LANES-1:0]                         lane_active;

  assign out_take = en_ctl && (state == ARRAY_RUN) && ((out_valid & engine_active) != '0);
  assign held_pop = (state == ARRAY_RUN) && (held_count != '0) && ext_wr.ready;
  assign held_push = out_take && !((held_count == '0) && ext_wr.ready);
  assign held_count_next = held_count + SLOT_CNT_W'(held_push) - SLOT_CNT_W'(held_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || run_start || (state == ARRAY_CLEAR)) begin
      held_head  <= 1'b0;
      held_tail  <= 1'b0;
      held_count <= '0;
    end else begin
      held_count <= held_count_next;
      if (held_push) held_tail <= !held_tail;
      if (held_pop) held_head <= !held_head;
    end
  end

  always_ff @(posedge clk) begin
    if (held_push) begin
      held_addr[held_tail]  <= take_addr;
      held_entry[held_tail] <= take_entry;
      held_soft[held_tail]  <= take_soft;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign take_addr[lane]   = out_addr[lane/2][lane%2];
    assign take_entry[lane]  = out_entry[lane/2][lane%2];
    assign take_soft[lane]   = out_soft[lane/2][lane%2];
    assign lane_active[lane] = engine_active[lane/2];
  end

  assign ext_wr.valid = ((held_count != '0) || out_take) && (state == ARRAY_RUN) ? lane_active : '0;
  assign ext_wr.addr = (held_count != '0) ? held_addr[held_head] : take_addr;
  assign ext_wr.entry = (held_count != '0) ? held_entry[held_head] : take_entry;
  assign ext_wr.soft_llr = (held_count != '0) ? held_soft[held_head] : take_soft;

  // ===========================================================================
  // Registered enable
  // ===========================================================================
  // Next-cycle view of the beat supply and of the write buffer room. A slot
  // must stay free for the output pair the engines may hand over next cycle.
  logic need_beat_next;
  logic beat_ok_next;

  assign need_beat_next = (state_next == ARRAY_RUN) &&
                          !(run_start ? (pairs == '0) :
                            (beats_done || (beat_take && (pairs_taken == pairs_last))));
  // Verible would pack the condition inside the select without spaces
  // verilog_format: off
  assign beat_ok_next = (beat_count_next != '0) &&
                        slot_ready_next[run_start ? 1'b0 :
                                        (pairs_taken[PAIR_IN_ROW_W] ^ row_end)];
  // verilog_format: on
  assign en_next = (!need_beat_next || beat_ok_next) && (held_count_next != SLOT_CNT_W'(SLOTS));

  // keep sits on each flop's block, because synthesis merges equal flops even
  // when their nets are kept
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) en_ctl <= 1'b1;
    else en_ctl <= en_next;
  end

  for (genvar w = 0; w < ENGINES; w++) begin : g_engine_en
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) engine_en[w] <= 1'b1;
      else engine_en[w] <= en_next;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  // ext_wr.idle is first looked at two cycles after the last write was
  // accepted, when the write queue already holds it and flips has settled
  assign ctl.done = (state == ARRAY_FLUSH) && flush_aged && ext_wr.idle;

  always_comb begin
    state_next = state;
    unique case (state)
      ARRAY_IDLE:  if (run_start) state_next = ARRAY_RUN;
      ARRAY_RUN: begin
        if (ctl.abandon) state_next = ARRAY_CLEAR;
        else if (beats_done && all_done && (held_count_next == '0)) state_next = ARRAY_FLUSH;
      end
      ARRAY_CLEAR: state_next = ARRAY_FLUSH;
      ARRAY_FLUSH: if (ctl.done) state_next = ARRAY_IDLE;
      default:     state_next = ARRAY_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ARRAY_IDLE;
      pairs_taken <= '0;
      done_seen   <= '0;
      flush_aged  <= 1'b0;
    end else begin
      state      <= state_next;
      flush_aged <= (state == ARRAY_FLUSH);
      if (run_start) begin
        pairs_taken <= '0;
        done_seen   <= '0;
      end else begin
        if (beat_take) pairs_taken <= pairs_taken + 1'b1;
        for (int w = 0; w < ENGINES; w++) begin
          if (engine_done[w] && en_ctl && (state == ARRAY_RUN)) done_seen[w] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      constituent <= 1'b0;
      first_half  <= 1'b1;
      first_run   <= 1'b1;
      edge_copy   <= 1'b0;
    end else if (run_start) begin
      constituent <= half.constituent;
      first_half  <= (half.half_index == '0);
      first_run   <= (half.half_index < HALF_W'(2));
      edge_copy   <= half.half_index[1];
    end
  end

  // Ready already in the cycle of done, so the next half-iteration can follow.
  // The tail metrics are not waited for. They are ready seven cycles after
  // the switch, and the last window asks for them only once the forward unit
  // has passed its last sub-window, which the array checker asserts.
  assign ctl.ready = ((state == ARRAY_IDLE) || ctl.done) && !half.job_switch && (engine_busy == '0);

  // ===========================================================================
  // Channel rows
  // ===========================================================================
  logic               land;
  logic               land_slot;
  logic               land_parity;
  logic [CHUNK_W-1:0] land_chunk;

  ptd_array_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (run_start),
      .stop           (run_stop),
      .first_half     (first_half),
      .constituent    (constituent),
      .windows        (windows),
      .subwins        (subwins),
      .leave          (leave_row),
      .leave_slot     (pairs_taken[PAIR_IN_ROW_W]),
      .re             (llr.re),
      .row            (llr.row),
      .land           (land),
      .land_slot      (land_slot),
      .land_parity    (land_parity),
      .land_chunk     (land_chunk),
      .slot_ready     (slot_ready),
      .slot_ready_next(slot_ready_next)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================
  for (genvar w = 0; w < ENGINES; w++) begin : g_engine
    llr_ch_t [          1:0] row_ls;
    llr_ch_t [          1:0] row_lp;
    llr_ch_t [          1:0] in_ls;
    ext_t    [          1:0] in_la;
    logic    [          1:0] in_hd;
    logic    [CH_DATA_W-1:0] land_data;

    // The upper half of the engines reads only its own bank for every window
    // count (bank_of). Those rows are wired without the bank select, so that
    // the array's layout piece passes them straight to the row buffers.
    if (w >= ENGINES / 2) begin : g_own_bank
      assign land_data = llr.data[w];
    end else begin : g_any_bank
      assign land_data = llr.data[bank_of(w, windows, land_chunk)];
    end

    ptd_array_rowbuf u_rowbuf (
        .clk        (clk),
        .land       (land && engine_active[w]),
        .land_slot  (land_slot),
        .land_parity(land_parity),
        .dec_shift  (dec_shift),
        .land_data  (land_data),
        .read_slot  (pairs_taken[PAIR_IN_ROW_W]),
        .read_pair  (pairs_taken[PAIR_IN_ROW_W-1:0]),
        .ls         (row_ls),
        .lp         (row_lp)
    );

    // Half-iteration 0 takes Ls from the channel, with La = 0 and the channel
    // decision as the old hard decision
    for (genvar i = 0; i < 2; i++) begin : g_step
      ext_entry_t entry;
      assign entry    = beat_entry[beat_head][2*w+i];
      assign in_ls[i] = first_half ? row_ls[i] : entry.ls;
      assign in_la[i] = first_half ? '0 : entry.ext;
      assign in_hd[i] = first_half ? row_ls[i][LLR_CH_W-1] : entry.hd;
    end

    // An abandoned half-iteration clears the engines for one cycle. Its
    // remaining beats are dropped by the interleaver at the next job switch.
    assign engine_rst_n[w] = rst_n && (state != ARRAY_CLEAR);
    assign engine_start[w] = need_beat && (pairs_taken == '0) && engine_active[w];
    assign strobe_ok[w]    = en_ctl && engine_active[w] && (state == ARRAY_RUN);

    ptd_siso_engine #(
        .SUBWIN_IDX_W(SUBWIN_CNT_W)
    ) u_engine (
        .clk         (clk),
        .rst_n       (engine_rst_n[w]),
        .cfg_poly_fb (poly_fb),
        .cfg_poly_ff (poly_ff),
        .cfg_steps   (steps),
        .cfg_scale   (ctl.scale),
        .en          (engine_en[w]),
        .start       (engine_start[w]),
        .alpha0      (alpha0[w]),
        .busy        (engine_busy[w]),
        .done        (engine_done[w]),
        .in_ls       (in_ls),
        .in_la       (in_la),
        .in_lp       (row_lp),
        .in_addr     ({beat_addr[beat_head][2*w+1], beat_addr[beat_head][2*w]}),
        .in_hd       (in_hd),
        .bend_req    (bend_req[w]),
        .bend_idx    (bend_idx[w]),
        .bend_vec    (bend_vec[w]),
        .bstart_valid(bstart_valid[w]),
        .bstart_idx  (bstart_idx[w]),
        .bstart_vec  (bstart_vec[w]),
        .aend_valid  (aend_valid[w]),
        .aend_vec    (aend_vec[w]),
        .out_valid   (out_valid[w]),
        .out_addr    (out_addr[w]),
        .out_entry   (out_entry[w]),
        .out_soft    (out_soft[w]),
        .out_flip    (out_flip[w])
    );
  end

  // ===========================================================================
  // Boundary metrics
  // ===========================================================================
  ptd_array_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .windows     (windows),
      .subwins     (subwins),
      .constituent (constituent),
      .first_run   (first_run),
      .edge_copy   (edge_copy),
      .tail_beta   (tail_beta),
      .alpha0      (alpha0),
      .aend_valid  (aend_valid & strobe_ok),
      .aend_vec    (aend_vec),
      .bend_req    (bend_req & strobe_ok),
      .bend_idx    (bend_idx),
      .bend_vec    (bend_vec),
      .bstart_valid(bstart_valid & strobe_ok),
      .bstart_idx  (bstart_idx),
      .bstart_vec  (bstart_vec)
  );

  // ===========================================================================
  // Sign flips
  // ===========================================================================
  logic [  LANES-1:0] flip_q;
  logic [FLIPS_W-1:0] flips;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_q <= '0;
      flips  <= '0;
    end else begin
      for (int w = 0; w < ENGINES; w++) begin
        flip_q[2*w+:2] <= (out_take && engine_active[w]) ? out_flip[w] : 2'b00;
      end
      if (run_start) flips <= '0;
      else flips <= flips + FLIPS_W'($countones(flip_q));
    end
  end

  assign ctl.flips = flips;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // The beat and held pointers are one bit each
  if (SLOTS != 2) begin : g_slots_check
    $error("SLOTS must be 2");
  end

endmodule
