// =============================================================================
// ptd_siso_array_formal.sv : SISO array proof harness, engines as stubs
// =============================================================================

module ptd_siso_array_formal
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    `include "ptd_siso_array_ports.svh"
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
      .ctl_ready       (ctl_ready),
      .ctl_done        (ctl_done),
      .ctl_flips       (ctl_flips),
      .llr_data        (llr_data),
      .llr_tail        (llr_tail),
      .llr_half        (llr_half),
      .llr_release_half(llr_release_half),
      .llr_re          (llr_re),
      .llr_row         (llr_row),
      .ext_rd_valid    (ext_rd_valid),
      .ext_rd_addr     (ext_rd_addr),
      .ext_rd_entry    (ext_rd_entry),
      .ext_rd_ready    (ext_rd_ready),
      .ext_wr_valid    (ext_wr_valid),
      .ext_wr_addr     (ext_wr_addr),
      .ext_wr_entry    (ext_wr_entry),
      .ext_wr_soft_llr (ext_wr_soft_llr),
      .ext_wr_ready    (ext_wr_ready),
      .ext_wr_idle     (ext_wr_idle)
  );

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
