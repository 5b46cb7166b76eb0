// =============================================================================
// ptd_siso_engine_chk.sv : SISO engine metric bounds and handshakes
// =============================================================================

module ptd_siso_engine_chk
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            en,
    input logic                            start,
    input logic                            busy,
    input logic                            done,
    input logic        [          K_W-1:0] cfg_steps,
    input logic                            cfg_fb_tap0,
    input logic        [      SCALE_W-1:0] cfg_scale,
    input metric_vec_t                     alpha0,
    input logic                            bend_req,
    input logic        [    SUB_IDX_W-1:0] bend_idx,
    input logic                            bend_capture,
    input logic                            bend_full,
    input logic                            bstart_valid,
    input logic        [    SUB_IDX_W-1:0] bstart_idx,
    input logic                            aend_valid,
    input logic                            out_valid,
    // forward recursion
    input logic                            fwd_valid,
    input logic                            fwd_set,
    input logic        [PAIR_IN_SUB_W-1:0] fwd_index,
    input branch_t     [        PATHS-1:0] fwd_branch,
    input metric_vec_t                     fwd_metric,
    // backward recursion
    input logic                            read_valid,
    input logic                            read_set,
    input logic        [PAIR_IN_SUB_W-1:0] read_index,
    input logic                            beta_load,
    input metric_vec_t                     bend_hold,
    input logic                            bwd_valid,
    input branch_t     [        PATHS-1:0] bwd_branch,
    input metric_vec_t                     bwd_metric
);

  localparam int HALF_RANGE = 1 << (METRIC_W - 1);
  localparam int FULL_RANGE = 1 << METRIC_W;

  // Signed difference to state 0, exact while the spread is under 512
  function automatic int relative(input metric_t value, input metric_t ref_value);
    metric_t diff;
    diff = value - ref_value;
    return diff[METRIC_W-1] ? int'(diff) - FULL_RANGE : int'(diff);
  endfunction

  function automatic int vector_spread(input int values[STATES]);
    int low, high;
    low  = values[0];
    high = values[0];
    for (int s = 1; s < STATES; s++) begin
      if (values[s] < low) low = values[s];
      if (values[s] > high) high = values[s];
    end
    return high - low;
  endfunction

  // ===========================================================================
  // Unbounded shadow recursions
  // ===========================================================================
  // The shadows run the same recursions in full-width integers from the loaded
  // start vectors, so a spread of 512 or more shows here even though it
  // aliases in the 10-bit metrics.
  int alpha_shadow[STATES];
  int beta_shadow[STATES];
  logic alpha_known;
  logic beta_known;

  int alpha_load[STATES];
  int beta_load_value[STATES];
  int alpha_next[STATES];
  int beta_next[STATES];
  int fwd_cand_spread;
  int bwd_cand_spread;
  int alpha_load_spread;
  int beta_load_spread;
  int alpha_next_spread;
  int beta_next_spread;
  logic fwd_metric_match;
  logic bwd_metric_match;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      alpha_load[s]      = relative(alpha0[s], alpha0[0]);
      beta_load_value[s] = relative(bend_hold[s], bend_hold[0]);
    end
    alpha_load_spread = vector_spread(alpha_load);
    beta_load_spread  = vector_spread(beta_load_value);

    // forward: the four paths into state d
    fwd_cand_spread   = 0;
    for (int d = 0; d < STATES; d++) begin
      int cand[RADIX];
      int low, high;
      for (int c = 0; c < RADIX; c++) begin
        cand[c] = alpha_shadow[path_src(fwd_path(d, c))] + int'(fwd_branch[fwd_path(d, c)]);
      end
      low  = cand[0];
      high = cand[0];
      for (int c = 1; c < RADIX; c++) begin
        if (cand[c] < low) low = cand[c];
        if (cand[c] > high) high = cand[c];
      end
      alpha_next[d] = high;
      if (high - low > fwd_cand_spread) fwd_cand_spread = high - low;
    end
    alpha_next_spread = vector_spread(alpha_next);

    // backward: the four paths out of state s
    bwd_cand_spread   = 0;
    for (int s = 0; s < STATES; s++) begin
      int cand[RADIX];
      int low, high;
      for (int c = 0; c < RADIX; c++) begin
        cand[c] = beta_shadow[path_dst(bwd_path(s, c))] + int'(bwd_branch[bwd_path(s, c)]);
      end
      low  = cand[0];
      high = cand[0];
      for (int c = 1; c < RADIX; c++) begin
        if (cand[c] < low) low = cand[c];
        if (cand[c] > high) high = cand[c];
      end
      beta_next[s] = high;
      if (high - low > bwd_cand_spread) bwd_cand_spread = high - low;
    end
    beta_next_spread = vector_spread(beta_next);

    // hardware metrics agree with the shadows modulo 1024
    fwd_metric_match = 1'b1;
    bwd_metric_match = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      if (relative(fwd_metric[s], fwd_metric[0]) != alpha_shadow[s] - alpha_shadow[0])
        fwd_metric_match = 1'b0;
      if (relative(bwd_metric[s], bwd_metric[0]) != beta_shadow[s] - beta_shadow[0])
        bwd_metric_match = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alpha_known <= 1'b0;
      beta_known  <= 1'b0;
    end else if (en) begin
      if (start) begin
        alpha_shadow <= alpha_load;
        alpha_known  <= 1'b1;
      end else if (fwd_valid) begin
        for (int s = 0; s < STATES; s++) alpha_shadow[s] <= alpha_next[s] - alpha_next[0];
      end
      if (beta_load) begin
        beta_shadow <= beta_load_value;
        beta_known  <= 1'b1;
      end else if (bwd_valid) begin
        for (int s = 0; s < STATES; s++) beta_shadow[s] <= beta_next[s] - beta_next[0];
      end
    end
  end

  // Largest spreads seen, printed at the end of the run
  int max_metric_spread;
  int max_cand_spread;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_metric_spread <= 0;
      max_cand_spread   <= 0;
    end else if (en) begin
      if (fwd_valid && alpha_known) begin
        if (alpha_next_spread > max_metric_spread) max_metric_spread <= alpha_next_spread;
        if (fwd_cand_spread > max_cand_spread) max_cand_spread <= fwd_cand_spread;
      end
      if (bwd_valid && beta_known) begin
        if (beta_next_spread > max_metric_spread) max_metric_spread <= beta_next_spread;
        if (bwd_cand_spread > max_cand_spread) max_cand_spread <= bwd_cand_spread;
      end
    end
  end

  final
    $display(
        "ptd_siso_engine_chk: %m max metric spread %0d, max candidate spread %0d",
        max_metric_spread,
        max_cand_spread
    );

  // ===========================================================================
  // Metric bounds
  // ===========================================================================
  a_alpha_start_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && start |-> alpha_load_spread < HALF_RANGE)
  else $error("forward start vector spread %0d", alpha_load_spread);

  a_beta_start_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && beta_load |-> beta_load_spread < HALF_RANGE)
  else $error("backward start vector spread %0d", beta_load_spread);

  a_fwd_cand_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && fwd_valid && alpha_known |-> fwd_cand_spread < HALF_RANGE)
  else $error("forward candidate spread %0d", fwd_cand_spread);

  a_fwd_metric_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && fwd_valid && alpha_known |-> alpha_next_spread < HALF_RANGE)
  else $error("forward metric spread %0d", alpha_next_spread);

  a_bwd_cand_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && bwd_valid && beta_known |-> bwd_cand_spread < HALF_RANGE)
  else $error("backward candidate spread %0d", bwd_cand_spread);

  a_bwd_metric_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && bwd_valid && beta_known |-> beta_next_spread < HALF_RANGE)
  else $error("backward metric spread %0d", beta_next_spread);

  a_fwd_metric_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && fwd_valid && alpha_known |-> fwd_metric_match)
  else $error("forward metrics differ from the shadow recursion");

  a_bwd_metric_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && bwd_valid && beta_known |-> bwd_metric_match)
  else $error("backward metrics differ from the shadow recursion");

  a_fwd_known :
  assert property (@(posedge clk) disable iff (!rst_n) en && fwd_valid |-> alpha_known);

  a_bwd_known :
  assert property (@(posedge clk) disable iff (!rst_n) en && bwd_valid |-> beta_known);

  // ===========================================================================
  // Window handshake
  // ===========================================================================
  logic [     PAIR_W:0] pair_count;
  logic [     PAIR_W:0] out_count;
  logic [SUB_CNT_W-1:0] sub_count;
  logic [SUB_CNT_W-1:0] req_count;
  logic [SUB_CNT_W-1:0] bstart_count;
  logic [          1:0] aend_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_count   <= '0;
      sub_count    <= '0;
      out_count    <= '0;
      req_count    <= '0;
      bstart_count <= '0;
      aend_count   <= '0;
    end else if (en) begin
      if (start) begin
        pair_count   <= (PAIR_W + 1)'(cfg_steps >> 1);
        sub_count    <= SUB_CNT_W'((int'(cfg_steps) / 2 + SUBWIN_PAIRS - 1) / SUBWIN_PAIRS);
        out_count    <= '0;
        req_count    <= '0;
        bstart_count <= '0;
        aend_count   <= '0;
      end else begin
        out_count    <= out_count + (PAIR_W + 1)'(out_valid);
        req_count    <= req_count + SUB_CNT_W'(bend_req);
        bstart_count <= bstart_count + SUB_CNT_W'(bstart_valid);
        aend_count   <= aend_count + 2'(aend_valid);
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) en && start |-> !busy);

  a_steps_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && start |-> !cfg_steps[0] && cfg_steps >= K_W'(6) && cfg_steps <= K_W'(K_MAX));

  a_config_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && start |-> cfg_fb_tap0 && cfg_scale <= SCALE_W'(SCALE_MAX));

  a_out_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && (out_valid || bend_req || bstart_valid || aend_valid) |-> busy && !start);

  a_done_with_out :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> out_valid);

  a_done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && done |-> out_count + 1'b1 == pair_count && req_count == sub_count &&
      bstart_count == sub_count && aend_count == 2'd1)
  else $error("window ended with %0d of %0d pairs", out_count + 1'b1, pair_count);

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && out_valid && !done |-> out_count + 1'b1 < pair_count);

  a_bend_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && bend_req |-> bend_idx == SUB_IDX_W'(req_count) && req_count < sub_count);

  a_bstart_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && bstart_valid |-> bstart_idx == SUB_IDX_W'(bstart_count) && bstart_count < sub_count);

  a_aend_once :
  assert property (@(posedge clk) disable iff (!rst_n) en && aend_valid |-> aend_count == 2'd0);

  // One request in flight, and never over a vector not yet used
  a_bend_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && bend_req |-> !bend_capture && !bend_full);

  a_bend_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) en && bend_req |=> !bend_req);

  a_beta_load_full :
  assert property (@(posedge clk) disable iff (!rst_n) en && beta_load |-> bend_full);

  // ===========================================================================
  // Sub-window buffer
  // ===========================================================================
  // An entry is live from its forward write until the backward read of its
  // step data and alpha. A write must not hit a live entry.
  logic [1:0][SUBWIN_PAIRS-1:0] live;
  logic                         write_hits_live;

  assign write_hits_live = live[fwd_set][fwd_index] &&
      !(read_valid && read_set == fwd_set && read_index == fwd_index);

  always_ff @(posedge clk) begin
    if (!rst_n) live <= '0;
    else if (en) begin
      if (read_valid) live[read_set][read_index] <= 1'b0;
      if (fwd_valid) live[fwd_set][fwd_index] <= 1'b1;
    end
  end

  a_swbuf_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) en && fwd_valid |-> !write_hits_live)
  else $error("sub-window buffer entry overwritten before the backward pass read it");

  a_swbuf_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && read_valid |-> live[read_set][read_index]);

endmodule

bind ptd_siso_engine ptd_siso_engine_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .en          (en),
    .start       (start),
    .busy        (busy),
    .done        (done),
    .cfg_steps   (cfg_steps),
    .cfg_fb_tap0 (cfg_poly_fb[0]),
    .cfg_scale   (cfg_scale),
    .alpha0      (alpha0),
    .bend_req    (bend_req),
    .bend_idx    (bend_idx),
    .bend_capture(bend_capture),
    .bend_full   (bend_full),
    .bstart_valid(bstart_valid),
    .bstart_idx  (bstart_idx),
    .aend_valid  (aend_valid),
    .out_valid   (out_valid),
    .fwd_valid   (fwd_valid),
    .fwd_set     (fwd_tag.set),
    .fwd_index   (fwd_tag.index),
    .fwd_branch  (fwd_branch),
    .fwd_metric  (fwd_metric),
    .read_valid  (rd_active),
    .read_set    (rd_sub[0]),
    .read_index  (rd_index),
    .beta_load   (beta_load),
    .bend_hold   (bend_hold),
    .bwd_valid   (bwd_valid),
    .bwd_branch  (bwd_branch),
    .bwd_metric  (bwd_metric)
);
