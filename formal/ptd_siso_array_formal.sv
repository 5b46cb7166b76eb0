// =============================================================================
// ptd_siso_array_formal.sv : SISO array proof harness, engines as stubs
// =============================================================================

module ptd_siso_array_formal
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,

    // controller
    input  logic                      half_job_switch,
    input  logic                      half_half_start,
    input  logic    [     HALF_W-1:0] half_half_index,
    input  logic                      half_constituent,
    input  logic                      half_hd_set,
    input  logic    [WIN_COUNT_W-1:0] ctl_windows,
    input  logic    [            1:0] ctl_memory,
    input  logic    [     POLY_W-1:0] ctl_poly_fb,
    input  logic    [     POLY_W-1:0] ctl_poly_ff,
    input  logic    [            1:0] ctl_dec_shift,
    input  logic                      ctl_ch_half,
    input  k_t                        ctl_steps,
    input  subwin_t                   ctl_subwins,
    input  logic    [ PAIR_CNT_W-1:0] ctl_pairs,
    input  logic    [    SCALE_W-1:0] ctl_scale,
    input  logic                      ctl_abandon,
    input  logic                      ctl_release_half,
    output logic                      ctl_ready,
    output logic                      ctl_done,
    output logic    [    FLIPS_W-1:0] ctl_flips,

    // channel store
    input  logic [ CH_BANKS-1:0][CH_DATA_W-1:0] llr_data,
    input  logic [TAIL_LLRS-1:0][ LLR_IN_W-1:0] llr_tail,
    output logic                                llr_half,
    output logic                                llr_release_half,
    output logic [ CH_BANKS-1:0]                llr_re,
    output logic [ CH_BANKS-1:0][ CH_ROW_W-1:0] llr_row,

    // extrinsic store
    input  logic                               ext_rd_valid,
    input  logic       [LANES-1:0][   K_W-1:0] ext_rd_addr,
    input  ext_entry_t [LANES-1:0]             ext_rd_entry,
    output logic                               ext_rd_ready,
    output logic       [LANES-1:0]             ext_wr_valid,
    output logic       [LANES-1:0][   K_W-1:0] ext_wr_addr,
    output ext_entry_t [LANES-1:0]             ext_wr_entry,
    output logic       [LANES-1:0][SOFT_W-1:0] ext_wr_soft_llr,
    input  logic                               ext_wr_ready,
    input  logic                               ext_wr_idle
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

  // The layout wrapper connects by name to the harness ports and rst_n
  ptd_siso_array_flat dut (.*);

  // The controller switches jobs only while the array is idle, as
  // a_switch_idle of ptd_siso_array_chk checks in simulation
  logic [1:0] state;

  assign state = 2'(dut.u_siso_array.state);

  always_comb begin
    if (rst_n && half_job_switch) assume (state == STATE_IDLE && !half_half_start);
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // A cycle with the enable low never ends a run. An engine's done holds
  // while its enable is low, so done_seen needs no enable term.
  always_ff @(posedge clk) begin
    if (rst_n && state == STATE_RUN && !dut.u_siso_array.en_ctl) begin
      a_stall_stays :
      assert (!(dut.u_siso_array.beats_done && dut.u_siso_array.held_count_next == '0));
    end
  end

  // invariants for the induction
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_engine_enable : assert (dut.u_siso_array.engine_en == {ENGINES{dut.u_siso_array.en_ctl}});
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

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_stall_done :
      cover (state == STATE_RUN && !dut.u_siso_array.en_ctl && dut.u_siso_array.engine_done != '0);
      c_flush : cover (state == STATE_FLUSH && dut.u_siso_array.engine_active != '0);
    end
  end

endmodule
