// =============================================================================
// ptd_siso_array_formal.sv : SISO array proof harness, engines as stubs
// =============================================================================

module ptd_siso_array_formal
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,

    // controller
    input logic                      job_switch,
    input logic                      half_start,
    input logic    [     HALF_W-1:0] half_index,
    input logic                      constituent,
    input logic                      hd_set,
    input logic    [WIN_COUNT_W-1:0] windows,
    input logic    [            1:0] memory,
    input logic    [     POLY_W-1:0] poly_fb,
    input logic    [     POLY_W-1:0] poly_ff,
    input logic    [            1:0] dec_shift,
    input logic                      ch_half,
    input k_t                        steps,
    input subwin_t                   subwins,
    input logic    [ PAIR_CNT_W-1:0] pairs,
    input logic    [    SCALE_W-1:0] scale,
    input logic                      abandon,
    input logic                      release_half,

    // channel store and extrinsic store
    input logic       [ CH_BANKS-1:0][CH_DATA_W-1:0] llr_data,
    input logic       [TAIL_LLRS-1:0][ LLR_IN_W-1:0] llr_tail,
    input logic                                      rd_valid,
    input logic       [    LANES-1:0][      K_W-1:0] rd_addr,
    input ext_entry_t [    LANES-1:0]                rd_entry,
    input logic                                      wr_ready,
    input logic                                      wr_idle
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

  ptd_half_if half ();
  ptd_siso_ctl_if ctl ();
  ptd_llr_rd_if llr ();
  ptd_ext_rd_if ext_rd ();
  ptd_ext_wr_if ext_wr ();

  always_comb begin
    half.job_switch  = job_switch;
    half.half_start  = half_start;
    half.half_index  = half_index;
    half.constituent = constituent;
    half.hd_set      = hd_set;
    ctl.windows      = windows;
    ctl.memory       = memory;
    ctl.poly_fb      = poly_fb;
    ctl.poly_ff      = poly_ff;
    ctl.dec_shift    = dec_shift;
    ctl.ch_half      = ch_half;
    ctl.steps        = steps;
    ctl.subwins      = subwins;
    ctl.pairs        = pairs;
    ctl.scale        = scale;
    ctl.abandon      = abandon;
    ctl.release_half = release_half;
    llr.data         = llr_data;
    llr.tail         = llr_tail;
    ext_rd.valid     = rd_valid;
    ext_rd.addr      = rd_addr;
    ext_rd.entry     = rd_entry;
    ext_wr.ready     = wr_ready;
    ext_wr.idle      = wr_idle;
  end

  ptd_siso_array dut (
      .clk   (clk),
      .rst_n (rst_n),
      .half  (half.unit),
      .ctl   (ctl.array),
      .llr   (llr.decode),
      .ext_rd(ext_rd.dst),
      .ext_wr(ext_wr.src)
  );

  // The controller switches jobs only while the array is idle, as
  // a_switch_idle of ptd_siso_array_chk checks in simulation
  logic [1:0] state;

  assign state = 2'(dut.state);

  always_comb begin
    if (rst_n && job_switch) assume (state == STATE_IDLE && !half_start);
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // A cycle with the enable low never ends a run. An engine's done holds
  // while its enable is low, so done_seen needs no enable term.
  always_ff @(posedge clk) begin
    if (rst_n && state == STATE_RUN && !dut.en_ctl) begin
      a_stall_stays : assert (!(dut.beats_done && dut.held_count_next == '0));
    end
  end

  // invariants for the induction
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_engine_enable : assert (dut.engine_en == {ENGINES{dut.en_ctl}});
      a_held_empty : assert (state == STATE_RUN || state == STATE_CLEAR || dut.held_count == '0);
      a_buffer_bound : assert (dut.held_count <= 2'd2 && dut.beat_count <= 2'd2);
      a_pairs_last : assert (dut.pairs == '0 || dut.pairs_last == dut.pairs - 1'b1);
      a_pairs_taken : assert (state != STATE_RUN || dut.pairs_taken <= dut.pairs);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_stall_done : cover (state == STATE_RUN && !dut.en_ctl && dut.engine_done != '0);
      c_flush : cover (state == STATE_FLUSH && dut.engine_active != '0);
    end
  end

endmodule
