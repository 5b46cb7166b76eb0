// =============================================================================
// ptd_formal_siso_array.sv : SISO array with stub units, for mutant proofs
// =============================================================================

// The engines, row buffers, boundary pool and tail unit are stubs. Their
// outputs are driven from the free_* inputs, which both copies of a miter
// share. Every signal those units read goes out on a cut port, so a miter
// that proves the cut ports equal also proves that the real units see equal
// inputs in both copies.
module ptd_formal_siso_array
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    `include "ptd_siso_array_ports.svh",

    // outputs of the stub units
    input logic       [ENGINES-1:0]                  free_done_next,
    input logic       [ENGINES-1:0]                  free_out_valid,
    input logic       [ENGINES-1:0][1:0][   K_W-1:0] free_out_addr,
    input ext_entry_t [ENGINES-1:0][1:0]             free_out_entry,
    input logic       [ENGINES-1:0][1:0][SOFT_W-1:0] free_out_soft,
    input logic       [ENGINES-1:0][1:0]             free_out_flip,
    input logic       [ENGINES-1:0]                  free_bend_req,
    input subwin_t    [ENGINES-1:0]                  free_bend_idx,
    input logic       [ENGINES-1:0]                  free_bstart_valid,
    input subwin_t    [ENGINES-1:0]                  free_bstart_idx,
    input state_vec_t [ENGINES-1:0]                  free_bstart_vec,
    input logic       [ENGINES-1:0]                  free_aend_valid,
    input state_vec_t [ENGINES-1:0]                  free_aend_vec,
    input llr_ch_t    [ENGINES-1:0][1:0]             free_row_ls,
    input llr_ch_t    [ENGINES-1:0][1:0]             free_row_lp,
    input state_vec_t [ENGINES-1:0]                  free_alpha0,
    input state_vec_t [ENGINES-1:0]                  free_bend_vec,
    input logic                                      free_tail_valid,
    input state_vec_t [        1:0]                  free_tail_beta,

    // inputs of the stub units
    output logic       [    ENGINES-1:0]          cut_engine_rst_n,
    output logic       [    ENGINES-1:0]          cut_engine_en,
    output logic       [    ENGINES-1:0]          cut_engine_start,
    output logic       [    ENGINES-1:0]          cut_engine_active,
    output logic       [     POLY_W-1:0]          cut_poly_fb,
    output logic       [     POLY_W-1:0]          cut_poly_ff,
    output k_t                                    cut_steps,
    output logic       [            1:0]          cut_memory,
    output logic       [            1:0]          cut_dec_shift,
    output logic       [WIN_COUNT_W-1:0]          cut_windows,
    output subwin_t                               cut_subwins,
    output logic                                  cut_first_half,
    output logic                                  cut_first_run,
    output logic                                  cut_edge_copy,
    output logic                                  cut_constituent,
    output logic                                  cut_tail_start,
    output logic       [    ENGINES-1:0]          cut_strobe_ok,
    output logic       [ PAIR_CNT_W-1:0]          cut_pairs_taken,
    output logic                                  cut_land,
    output logic                                  cut_land_slot,
    output logic                                  cut_land_parity,
    output logic       [    CHUNK_W-1:0]          cut_land_chunk,
    output logic       [      LANES-1:0][K_W-1:0] cut_beat_addr,
    output ext_entry_t [      LANES-1:0]          cut_beat_entry
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;
  localparam logic [1:0] STATE_CLEAR = 2'd2;
  localparam logic [1:0] STATE_FLUSH = 2'd3;

  // ===========================================================================
  // Reset and array
  // ===========================================================================
  logic       rst_n;
  logic       calm;
  logic [7:0] calm_cycles;

  ptd_formal_calm u_calm (
      .clk        (clk),
      .quiet      (1'b0),
      .rst_n      (rst_n),
      .calm       (calm),
      .calm_cycles(calm_cycles)
  );

  logic                                    array_ctl_ready;
  logic                                    array_ctl_done;
  logic       [ FLIPS_W-1:0]               array_ctl_flips;
  logic                                    array_llr_half;
  logic                                    array_llr_release_half;
  logic       [CH_BANKS-1:0]               array_llr_re;
  logic       [CH_BANKS-1:0][CH_ROW_W-1:0] array_llr_row;
  logic                                    array_ext_rd_ready;
  logic       [   LANES-1:0]               array_ext_wr_valid;
  logic       [   LANES-1:0][     K_W-1:0] array_ext_wr_addr;
  ext_entry_t [   LANES-1:0]               array_ext_wr_entry;
  logic       [   LANES-1:0][  SOFT_W-1:0] array_ext_wr_soft_llr;

  ptd_siso_array_flat dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .half_job_switch (half_job_switch),
      .half_half_start (half_half_start),
      .half_half_index (half_half_index),
      .half_constituent(half_constituent),
      .half_hd_set     (half_hd_set),
      .ctl_windows     (ctl_windows),
      .ctl_memory      (ctl_memory),
      .ctl_poly_fb     (ctl_poly_fb),
      .ctl_poly_ff     (ctl_poly_ff),
      .ctl_dec_shift   (ctl_dec_shift),
      .ctl_ch_half     (ctl_ch_half),
      .ctl_steps       (ctl_steps),
      .ctl_subwins     (ctl_subwins),
      .ctl_pairs       (ctl_pairs),
      .ctl_scale       (ctl_scale),
      .ctl_abandon     (ctl_abandon),
      .ctl_release_half(ctl_release_half),
      .ctl_ready       (array_ctl_ready),
      .ctl_done        (array_ctl_done),
      .ctl_flips       (array_ctl_flips),
      .llr_data        (llr_data),
      .llr_tail        (llr_tail),
      .llr_half        (array_llr_half),
      .llr_release_half(array_llr_release_half),
      .llr_re          (array_llr_re),
      .llr_row         (array_llr_row),
      .ext_rd_valid    (ext_rd_valid),
      .ext_rd_addr     (ext_rd_addr),
      .ext_rd_entry    (ext_rd_entry),
      .ext_rd_ready    (array_ext_rd_ready),
      .ext_wr_valid    (array_ext_wr_valid),
      .ext_wr_addr     (array_ext_wr_addr),
      .ext_wr_entry    (array_ext_wr_entry),
      .ext_wr_soft_llr (array_ext_wr_soft_llr),
      .ext_wr_ready    (ext_wr_ready),
      .ext_wr_idle     (ext_wr_idle)
  );


  // The outputs count from the first cycle after reset. Before it, they show
  // the free start state, which no controller sees.
  assign ctl_ready         = rst_n && array_ctl_ready;
  assign ctl_done          = rst_n && array_ctl_done;
  assign ctl_flips         = rst_n ? array_ctl_flips : '0;
  assign llr_half          = rst_n && array_llr_half;
  assign llr_release_half  = rst_n && array_llr_release_half;
  assign llr_re            = rst_n ? array_llr_re : '0;
  assign llr_row           = rst_n ? array_llr_row : '0;
  assign ext_rd_ready      = rst_n && array_ext_rd_ready;
  assign ext_wr_valid      = rst_n ? array_ext_wr_valid : '0;
  assign ext_wr_addr       = rst_n ? array_ext_wr_addr : '0;
  assign ext_wr_entry      = rst_n ? array_ext_wr_entry : '0;
  assign ext_wr_soft_llr   = rst_n ? array_ext_wr_soft_llr : '0;

  // ===========================================================================
  // Cut ports
  // ===========================================================================
  assign cut_engine_rst_n  = dut.u_siso_array.engine_rst_n;
  assign cut_engine_en     = dut.u_siso_array.engine_en;
  assign cut_engine_start  = dut.u_siso_array.engine_start;
  assign cut_engine_active = dut.u_siso_array.engine_active;
  assign cut_poly_fb       = dut.u_siso_array.poly_fb;
  assign cut_poly_ff       = dut.u_siso_array.poly_ff;
  assign cut_steps         = dut.u_siso_array.steps;
  assign cut_memory        = dut.u_siso_array.memory;
  assign cut_dec_shift     = dut.u_siso_array.dec_shift;
  assign cut_windows       = dut.u_siso_array.windows;
  assign cut_subwins       = dut.u_siso_array.subwins;
  assign cut_first_half    = dut.u_siso_array.first_half;
  assign cut_first_run     = dut.u_siso_array.first_run;
  assign cut_edge_copy     = dut.u_siso_array.edge_copy;
  assign cut_constituent   = dut.u_siso_array.constituent;
  assign cut_tail_start    = dut.u_siso_array.switch_delay[1];
  assign cut_strobe_ok     = dut.u_siso_array.strobe_ok;
  assign cut_pairs_taken   = dut.u_siso_array.pairs_taken;
  assign cut_land          = dut.u_siso_array.land;
  assign cut_land_slot     = dut.u_siso_array.land_slot;
  assign cut_land_parity   = dut.u_siso_array.land_parity;
  assign cut_land_chunk    = dut.u_siso_array.land_chunk;
  assign cut_beat_addr     = dut.u_siso_array.beat_addr[dut.u_siso_array.beat_head];
  assign cut_beat_entry    = dut.u_siso_array.beat_entry[dut.u_siso_array.beat_head];

  // ===========================================================================
  // Stub outputs
  // ===========================================================================
  for (genvar w = 0; w < ENGINES; w++) begin : g_free
    assign dut.u_siso_array.g_engine[w].u_engine.out_valid    = free_out_valid[w];
    assign dut.u_siso_array.g_engine[w].u_engine.out_addr     = free_out_addr[w];
    assign dut.u_siso_array.g_engine[w].u_engine.out_entry    = free_out_entry[w];
    assign dut.u_siso_array.g_engine[w].u_engine.out_soft     = free_out_soft[w];
    assign dut.u_siso_array.g_engine[w].u_engine.out_flip     = free_out_flip[w];
    assign dut.u_siso_array.g_engine[w].u_engine.bend_req     = free_bend_req[w];
    assign dut.u_siso_array.g_engine[w].u_engine.bend_idx     = free_bend_idx[w];
    assign dut.u_siso_array.g_engine[w].u_engine.bstart_valid = free_bstart_valid[w];
    assign dut.u_siso_array.g_engine[w].u_engine.bstart_idx   = free_bstart_idx[w];
    assign dut.u_siso_array.g_engine[w].u_engine.bstart_vec   = free_bstart_vec[w];
    assign dut.u_siso_array.g_engine[w].u_engine.aend_valid   = free_aend_valid[w];
    assign dut.u_siso_array.g_engine[w].u_engine.aend_vec     = free_aend_vec[w];
    assign dut.u_siso_array.g_engine[w].u_rowbuf.ls           = free_row_ls[w];
    assign dut.u_siso_array.g_engine[w].u_rowbuf.lp           = free_row_lp[w];
  end

  assign dut.u_siso_array.u_pool.alpha0   = free_alpha0;
  assign dut.u_siso_array.u_pool.bend_vec = free_bend_vec;
  assign dut.u_siso_array.u_tail.valid    = free_tail_valid;
  assign dut.u_siso_array.u_tail.beta     = free_tail_beta;

  // The engine stub lets done rise while the engine is idle. Here done_next
  // is held low unless busy is high after the cycle, which is the rule that
  // ptd_formal_siso_engine proves of the engine.
  for (genvar w = 0; w < ENGINES; w++) begin : g_done
    logic busy_next;

    assign busy_next = dut.u_siso_array.engine_start[w] ||
                       (dut.u_siso_array.engine_busy[w] && !dut.u_siso_array.engine_done[w]);
    assign dut.u_siso_array.g_engine[w].u_engine.done_next = free_done_next[w] && busy_next;
  end

  // ===========================================================================
  // Controller
  // ===========================================================================
  // A job switch comes only while the array is idle, as a_switch_idle of
  // ptd_siso_array_chk checks in simulation
  logic [1:0] state;

  assign state = 2'(dut.u_siso_array.state);

  always_comb begin
    if (rst_n && half_job_switch) assume (state == STATE_IDLE && !half_half_start);
  end

  // ===========================================================================
  // Run end
  // ===========================================================================
  // The checks of ptd_siso_array_formal, so that a proof may lean on them. A
  // cycle with the enable low never ends a run.
  logic en_ctl;

  assign en_ctl = dut.u_siso_array.en_ctl;

  always_comb begin
    if (rst_n) begin
      if (state == STATE_RUN && !en_ctl) begin
        a_stall_stays :
        assert (!(dut.u_siso_array.beats_done && dut.u_siso_array.held_count_next == '0));
      end
      a_engine_enable : assert (dut.u_siso_array.engine_en == {ENGINES{en_ctl}});
      a_held_empty :
      assert (state == STATE_RUN || state == STATE_CLEAR || dut.u_siso_array.held_count == '0);
      a_buffer_bound :
      assert (dut.u_siso_array.held_count <= 2'd2 && dut.u_siso_array.beat_count <= 2'd2);
      a_pairs_last :
      assert (dut.u_siso_array.pairs == '0 ||
              dut.u_siso_array.pairs_last == dut.u_siso_array.pairs - 1'b1);
      a_pairs_taken :
      assert (state != STATE_RUN || dut.u_siso_array.pairs_taken <= dut.u_siso_array.pairs);
    end
  end

  // Engine ends seen in a run with the enable high, as done_seen takes them,
  // and seen at all. An end seen only with the enable low is still held by
  // its engine, so both rules reach the same end of the run.
  logic [ENGINES-1:0] seen_enabled;
  logic [ENGINES-1:0] seen_any;

  always_ff @(posedge clk) begin
    if (!rst_n || dut.u_siso_array.run_start) begin
      seen_enabled <= '0;
      seen_any     <= '0;
    end else if (state == STATE_RUN) begin
      seen_enabled <= seen_enabled | (dut.u_siso_array.engine_done & {ENGINES{en_ctl}});
      seen_any     <= seen_any | dut.u_siso_array.engine_done;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_seen_rule :
      assert (dut.u_siso_array.done_seen == seen_enabled || dut.u_siso_array.done_seen == seen_any);
      a_seen_order : assert ((seen_enabled & ~seen_any) == '0);
      if (state == STATE_RUN) begin
        a_seen_held : assert ((seen_any & ~seen_enabled & ~dut.u_siso_array.engine_done) == '0);
      end
    end
  end


  // ===========================================================================
  // Engine busy
  // ===========================================================================
  // An engine is started only while idle, which the done rule above and the
  // proof of ptd_formal_siso_engine need. No engine is busy once the run has
  // ended.
  logic [ENGINES-1:0] busy;

  assign busy = dut.u_siso_array.engine_busy;

  always_comb begin
    if (rst_n) begin
      a_start_idle :
      assert ((dut.u_siso_array.engine_start & dut.u_siso_array.engine_rst_n & busy) == '0);
      a_done_busy : assert ((dut.u_siso_array.engine_done & ~busy) == '0);
      a_idle_engines : assert (!(state == STATE_IDLE || state == STATE_FLUSH) || busy == '0);
      a_active_busy : assert ((busy & ~dut.u_siso_array.engine_active) == '0);
      a_first_beat :
      assert (state != STATE_RUN || dut.u_siso_array.pairs_taken != '0 || (busy | seen_any) == '0);
      a_seen_idle : assert (state != STATE_RUN || (seen_enabled & busy) == '0);
    end
  end

endmodule
