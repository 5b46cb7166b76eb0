// =============================================================================
// ptd_formal_siso_engine.sv : engine busy and done rule, proof harness
// =============================================================================

// Started only while idle, as the array does, an engine raises done only
// while it is busy, and done changes only in a cycle with the enable high
// or in reset. The engine stub in the array miter (ptd_formal_siso_array)
// relies on both rules.
module ptd_formal_siso_engine
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input logic                           clk,
    input logic                           clear_n,
    input logic    [ POLY_W-1:0]          cfg_poly_fb,
    input logic    [ POLY_W-1:0]          cfg_poly_ff,
    input logic    [    K_W-1:0]          cfg_steps,
    input logic    [SCALE_W-1:0]          cfg_scale,
    input logic                           en,
    input logic                           start,
    input metric_t [ STATES-1:0]          alpha0,
    input llr_ch_t [        1:0]          in_ls,
    input ext_t    [        1:0]          in_la,
    input llr_ch_t [        1:0]          in_lp,
    input logic    [        1:0][K_W-1:0] in_addr,
    input logic    [        1:0]          in_hd,
    input metric_t [ STATES-1:0]          bend_vec
);

  // ===========================================================================
  // Reset and engine
  // ===========================================================================
  logic       rst_n;
  logic       calm;
  logic [7:0] calm_cycles;
  logic       engine_rst_n;
  logic       busy;
  logic       done;

  ptd_formal_calm u_calm (
      .clk        (clk),
      .quiet      (1'b0),
      .rst_n      (rst_n),
      .calm       (calm),
      .calm_cycles(calm_cycles)
  );

  // The array also resets its engines for a cycle when it abandons a run
  assign engine_rst_n = rst_n && clear_n;

  ptd_siso_engine u_engine (
      .clk         (clk),
      .rst_n       (engine_rst_n),
      .cfg_poly_fb (cfg_poly_fb),
      .cfg_poly_ff (cfg_poly_ff),
      .cfg_steps   (cfg_steps),
      .cfg_scale   (cfg_scale),
      .en          (en),
      .start       (start),
      .alpha0      (alpha0),
      .busy        (busy),
      .done        (done),
      .in_ls       (in_ls),
      .in_la       (in_la),
      .in_lp       (in_lp),
      .in_addr     (in_addr),
      .in_hd       (in_hd),
      .bend_req    (),
      .bend_idx    (),
      .bend_vec    (bend_vec),
      .bstart_valid(),
      .bstart_idx  (),
      .bstart_vec  (),
      .aend_valid  (),
      .aend_vec    (),
      .out_valid   (),
      .out_addr    (),
      .out_entry   (),
      .out_soft    (),
      .out_flip    ()
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    if (engine_rst_n && start) assume (!busy);
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic done_past;
  logic en_past;
  logic rst_past;

  always_ff @(posedge clk) begin
    done_past <= done;
    en_past   <= en;
    rst_past  <= engine_rst_n;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_done_busy : assert (!done || busy);
      if (rst_past && !en_past) a_done_holds : assert (done == done_past);
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================
  // The end of a window is one token. It waits in the read schedule until the
  // last sub-window starts, then moves with the enable through the backward
  // and output stages to done. The input stage counts sub-window ends, so the
  // last sub-window counts as written only once the final pair is.
  localparam int unsigned TOKEN_STAGES = 9;
  localparam int unsigned COUNT_W = SUB_CNT_W + 1;

  logic                    in_active;
  logic [      PAIR_W-1:0] in_pair;
  logic [      PAIR_W-1:0] pair_last;
  logic [   SUB_IDX_W-1:0] sub_last;
  logic                    src_valid;
  logic                    src_sub_end;
  logic                    src_win_end;
  logic                    fwd_valid;
  logic                    fwd_sub_end;
  logic                    fwd_win_end;
  logic [   SUB_CNT_W-1:0] sub_written;
  logic [     COUNT_W-1:0] sub_ends;
  logic [     COUNT_W-1:0] sub_total;
  logic [   SUB_CNT_W-1:0] next_sub;
  logic                    rd_active;
  logic [   SUB_IDX_W-1:0] rd_sub;
  logic [TOKEN_STAGES-1:0] token;
  logic                    upstream_idle;
  logic                    window_read;

  assign in_active = u_engine.in_active;
  assign in_pair = u_engine.in_pair;
  assign pair_last = u_engine.pair_last;
  assign sub_last = u_engine.sub_last;
  assign src_valid = u_engine.src_valid;
  assign src_sub_end = u_engine.src_tag.sub_end;
  assign src_win_end = u_engine.src_tag.win_end;
  assign fwd_valid = u_engine.fwd_valid;
  assign fwd_sub_end = u_engine.fwd_tag.sub_end;
  assign fwd_win_end = u_engine.fwd_tag.win_end;
  assign sub_written = u_engine.sub_written;
  assign next_sub = u_engine.next_sub;
  assign rd_active = u_engine.rd_active;
  assign rd_sub = u_engine.rd_sub;

  // Sub-windows written or on their way to the buffer, one bit wider than the
  // engine count so that no state of the induction wraps it
  assign sub_ends = COUNT_W'(sub_written) + COUNT_W'(src_valid & src_sub_end) +
      COUNT_W'(fwd_valid & fwd_sub_end);
  assign sub_total = COUNT_W'(sub_last) + 1'b1;

  // Token stages, from the read schedule to done
  assign token[0] = next_sub <= SUB_CNT_W'(sub_last);
  assign token[1] = rd_active && rd_sub == sub_last;
  assign token[2] = u_engine.bwd_valid && u_engine.bwd_tag.win_end;
  assign token[3] = u_engine.u_llr.sum_last;
  assign token[4] = u_engine.u_llr.part_last;
  assign token[5] = u_engine.u_llr.best_last;
  assign token[6] = u_engine.u_llr.out_last;
  assign token[7] = u_engine.u_scale.prod_last;
  assign token[8] = done;

  assign upstream_idle = !in_active && !src_valid && !fwd_valid;
  assign window_read = COUNT_W'(next_sub) == sub_total && COUNT_W'(sub_written) == sub_total;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_window_fields : assert (sub_last == pair_last[PAIR_W-1:PAIR_IN_SUB_W]);
      a_token_once : assert ((token & (token - 1'b1)) == '0);
      a_idle :
      assert (busy || (token[TOKEN_STAGES-1:1] == '0 && upstream_idle && !rd_active &&
                       next_sub == sub_written));
      a_read_behind : assert (next_sub <= sub_written);
      a_read_sub : assert (!rd_active || SUB_CNT_W'(rd_sub) + 1'b1 == next_sub);
      a_read_end : assert (token[TOKEN_STAGES-1:1] == '0 || (upstream_idle && window_read));
      a_read_done : assert (token[TOKEN_STAGES-1:2] == '0 || !rd_active);
      a_pair_count :
      assert (!busy || !in_active ||
              (in_pair <= pair_last && sub_ends == COUNT_W'(in_pair[PAIR_W-1:PAIR_IN_SUB_W])));
      a_sub_count : assert (!busy || in_active || sub_ends == sub_total);
      a_src_last :
      assert (!src_valid || (src_win_end ? !in_active && src_sub_end : !busy || in_active));
      a_fwd_last :
      assert (!fwd_valid ||
              (fwd_win_end ? !in_active && !src_valid && fwd_sub_end :
                             !busy || in_active || src_valid));
    end
  end

endmodule
