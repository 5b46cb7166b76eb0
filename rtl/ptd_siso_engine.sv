// =============================================================================
// ptd_siso_engine.sv : radix-4 max-log-MAP SISO engine
// =============================================================================

module ptd_siso_engine
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
#(
    parameter int unsigned SUBWIN_IDX_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Window configuration, sampled with start
    input logic [ POLY_W-1:0] cfg_poly_fb,
    input logic [ POLY_W-1:0] cfg_poly_ff,
    input logic [    K_W-1:0] cfg_steps,    // window length S, even, 6 to 6144
    input logic [SCALE_W-1:0] cfg_scale,    // extrinsic scale of this half, 0 to 16

    // Control. While en is low the engine holds every register, and a strobe
    // (start, bend_req, bstart_valid, aend_valid, out_valid, done) counts only
    // in a cycle with en high.
    input  logic                 en,
    input  logic                 start,   // first step pair of a window
    input  metric_t [STATES-1:0] alpha0,  // forward start vector, with start
    output logic                 busy,
    output logic                 done,    // with the last output pair

    // Step pairs, one per enabled cycle from start for S/2 cycles
    // Index 0 is the even step of the pair, index 1 the odd step.
    input llr_ch_t [1:0]          in_ls,
    input ext_t    [1:0]          in_la,
    input llr_ch_t [1:0]          in_lp,
    input logic    [1:0][K_W-1:0] in_addr,
    input logic    [1:0]          in_hd,    // previous hard decision

    // Backward start vector of sub-window bend_idx, read from the boundary
    // store. bend_vec is sampled in the cycle after bend_req, whatever en is.
    output logic                       bend_req,
    output logic    [SUBWIN_IDX_W-1:0] bend_idx,
    input  metric_t [      STATES-1:0] bend_vec,

    // Backward metric at the first step of sub-window bstart_idx, state 0 at zero
    output logic                       bstart_valid,
    output logic    [SUBWIN_IDX_W-1:0] bstart_idx,
    output metric_t [      STATES-1:0] bstart_vec,

    // Forward metric at step S, state 0 at zero
    output logic                 aend_valid,
    output metric_t [STATES-1:0] aend_vec,

    // Decoded step pairs, in reverse order within each sub-window
    output logic                         out_valid,
    output logic       [1:0][   K_W-1:0] out_addr,
    output ext_entry_t [1:0]             out_entry,  // ls, scaled extrinsic, new hd
    output logic       [1:0][SOFT_W-1:0] out_soft,   // sat8(Lapp)
    output logic       [1:0]             out_flip    // new hd differs from in_hd
);

  if (SUBWIN_IDX_W < SUB_IDX_W) begin : g_width_check
    $error("SUBWIN_IDX_W must be at least %0d", SUB_IDX_W);
  end

  // ===========================================================================
  // Window set-up
  // ===========================================================================
  label_t [        PATHS-1:0] label;
  logic   [       PAIR_W-1:0] cfg_pair_last;
  logic   [       PAIR_W-1:0] pair_last;
  logic   [    SUB_IDX_W-1:0] sub_last;
  logic   [PAIR_IN_SUB_W-1:0] tail_pair_last;
  logic   [      SCALE_W-1:0] scale;
  logic                       start_take;
  logic                       done_take;

  assign start_take    = en & start;
  assign cfg_pair_last = PAIR_W'((cfg_steps >> 1) - 1'b1);

  ptd_siso_labels u_labels (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (start_take),
      .poly_fb(cfg_poly_fb),
      .poly_ff(cfg_poly_ff),
      .label  (label)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_last      <= '0;
      sub_last       <= '0;
      tail_pair_last <= '0;
      scale          <= '0;
    end else if (start_take) begin
      pair_last      <= cfg_pair_last;
      sub_last       <= cfg_pair_last[PAIR_W-1:PAIR_IN_SUB_W];
      tail_pair_last <= cfg_pair_last[PAIR_IN_SUB_W-1:0];
      scale          <= cfg_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (start_take) busy <= 1'b1;
    else if (done_take) busy <= 1'b0;
  end

  // ===========================================================================
  // Input stage
  // ===========================================================================
  logic              in_active;
  logic [PAIR_W-1:0] in_pair;
  logic [PAIR_W-1:0] take_pair;
  logic              take_last;
  logic              take;

  assign take      = en & (start | in_active);
  assign take_pair = start ? '0 : in_pair;
  assign take_last = take_pair == (start ? cfg_pair_last : pair_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_active <= 1'b0;
      in_pair   <= '0;
    end else if (take) begin
      in_active <= !take_last;
      in_pair   <= take_pair + 1'b1;
    end
  end

  // Step tags: pair in sub-window, buffer set, last of sub-window and window
  typedef struct packed {
    logic [PAIR_IN_SUB_W-1:0] index;
    logic                     set;
    logic                     sub_end;
    logic                     win_end;
  } fwd_tag_t;

  logic                    src_valid;
  fwd_tag_t                src_tag;
  llr_ch_t  [1:0]          src_ls;
  ext_t     [1:0]          src_la;
  llr_ch_t  [1:0]          src_lp;
  logic     [1:0][K_W-1:0] src_addr;
  logic     [1:0]          src_hd;

  always_ff @(posedge clk) begin
    if (!rst_n) src_valid <= 1'b0;
    else if (en) src_valid <= take;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      src_tag.index   <= take_pair[PAIR_IN_SUB_W-1:0];
      src_tag.set     <= take_pair[PAIR_IN_SUB_W];
      src_tag.sub_end <= &take_pair[PAIR_IN_SUB_W-1:0] | take_last;
      src_tag.win_end <= take_last;
      src_ls          <= in_ls;
      src_la          <= in_la;
      src_lp          <= in_lp;
      src_addr        <= in_addr;
      src_hd          <= in_hd;
    end
  end

  // ===========================================================================
  // Forward branch metrics
  // ===========================================================================
  ext_t       [      1:0] src_lsa;
  branch_t    [PATHS-1:0] fwd_branch;
  logic                   fwd_valid;
  fwd_tag_t               fwd_tag;
  pair_data_t             fwd_data;

  always_comb begin
    for (int step = 0; step < 2; step++) begin
      logic signed [EXT_W:0] sum;
      sum = (EXT_W + 1)'(src_ls[step]) + (EXT_W + 1)'(src_la[step]);
      if (sum > (EXT_W + 1)'(EXT_SAT)) src_lsa[step] = ext_t'(EXT_SAT);
      else if (sum < -(EXT_W + 1)'(EXT_SAT)) src_lsa[step] = ext_t'(-EXT_SAT);
      else src_lsa[step] = ext_t'(sum);
    end
  end

  ptd_siso_bmu u_fwd_bmu (
      .clk   (clk),
      .en    (en),
      .label (label),
      .lsa   (src_lsa),
      .lp    (src_lp),
      .branch(fwd_branch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) fwd_valid <= 1'b0;
    else if (en) fwd_valid <= src_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      fwd_tag       <= src_tag;
      fwd_data.lsa  <= src_lsa;
      fwd_data.lp   <= src_lp;
      fwd_data.pass <= '{ls: src_ls, addr: src_addr, hd: src_hd};
    end
  end

  // ===========================================================================
  // Forward recursion
  // ===========================================================================
  metric_vec_t fwd_metric;

  ptd_siso_fwd u_fwd (
      .clk        (clk),
      .en         (en),
      .load       (start),
      .load_metric(alpha0),
      .update     (fwd_valid),
      .branch     (fwd_branch),
      .metric     (fwd_metric)
  );

  // Alpha at step S
  logic aend_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aend_pending <= 1'b0;
      aend_valid   <= 1'b0;
    end else if (en) begin
      aend_pending <= fwd_valid & fwd_tag.win_end;
      aend_valid   <= aend_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (en && aend_pending) aend_vec <= normalise(fwd_metric);
  end

  // ===========================================================================
  // Sub-window buffer
  // ===========================================================================
  logic                            rd_active;
  logic        [    SUB_IDX_W-1:0] rd_sub;
  logic        [PAIR_IN_SUB_W-1:0] rd_index;
  logic                            rd_first;
  pair_data_t                      data_word;
  metric_vec_t                     alpha_word;

  // The step data is read without a register, because the backward branch
  // metrics have room for the select in their stage
  ptd_siso_swbuf #(
      .WIDTH   ($bits(pair_data_t)),
      .READ_REG(1'b0)
  ) u_data_buf (
      .clk     (clk),
      .en      (en),
      .wr_valid(fwd_valid),
      .wr_set  (fwd_tag.set),
      .wr_index(fwd_tag.index),
      .wr_data (fwd_data),
      .rd_set  (rd_sub[0]),
      .rd_index(rd_index),
      .rd_data (data_word)
  );

  ptd_siso_swbuf #(
      .WIDTH($bits(metric_vec_t))
  ) u_alpha_buf (
      .clk     (clk),
      .en      (en),
      .wr_valid(fwd_valid),
      .wr_set  (fwd_tag.set),
      .wr_index(fwd_tag.index),
      .wr_data (fwd_metric),
      .rd_set  (rd_sub[0]),
      .rd_index(rd_index),
      .rd_data (alpha_word)
  );

  // ===========================================================================
  // Backward start vectors
  // ===========================================================================
  logic        [SUB_CNT_W-1:0] req_sub;
  logic                        bend_capture;
  logic                        bend_full;
  metric_vec_t                 bend_hold;
  logic                        beta_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bend_req <= 1'b0;
      bend_idx <= '0;
      req_sub  <= '0;
    end else if (en) begin
      if (start) begin
        bend_req <= 1'b1;
        bend_idx <= '0;
        req_sub  <= SUB_CNT_W'(1);
      end else if (bend_req) begin
        bend_req <= 1'b0;
      end else if (busy && !bend_capture && !bend_full && req_sub <= SUB_CNT_W'(sub_last)) begin
        bend_req <= 1'b1;
        bend_idx <= SUBWIN_IDX_W'(req_sub);
        req_sub  <= req_sub + 1'b1;
      end
    end
  end

  // The vector arrives in the cycle after the request even when en is low,
  // so these two registers ignore en.
  always_ff @(posedge clk) begin
    if (!rst_n) bend_capture <= 1'b0;
    else bend_capture <= en & bend_req;
  end

  always_ff @(posedge clk) begin
    if (bend_capture) bend_hold <= bend_vec;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) bend_full <= 1'b0;
    else if (bend_capture) bend_full <= 1'b1;
    else if (en && beta_load) bend_full <= 1'b0;
  end

  // ===========================================================================
  // Backward read schedule
  // ===========================================================================
  logic [SUB_CNT_W-1:0] next_sub;
  logic [SUB_CNT_W-1:0] sub_written;
  logic [SUB_CNT_W-1:0] sub_written_next;
  logic                 run_end;
  logic                 run_start;

  assign sub_written_next = sub_written + SUB_CNT_W'(fwd_valid & fwd_tag.sub_end);
  assign run_end = rd_active & (rd_index == '0);
  assign run_start = (!rd_active | run_end) & bend_full & (next_sub < sub_written_next) &
      (next_sub <= SUB_CNT_W'(sub_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sub_written <= '0;
      next_sub    <= '0;
      rd_active   <= 1'b0;
      rd_sub      <= '0;
      rd_index    <= '0;
      rd_first    <= 1'b0;
    end else if (en) begin
      sub_written <= start ? '0 : sub_written_next;
      rd_first    <= 1'b0;
      if (start) begin
        next_sub  <= '0;
        rd_active <= 1'b0;
      end else if (run_start) begin
        rd_active <= 1'b1;
        rd_sub    <= SUB_IDX_W'(next_sub);
        rd_index  <= (next_sub == SUB_CNT_W'(sub_last)) ? tail_pair_last : '1;
        rd_first  <= 1'b1;
        next_sub  <= next_sub + 1'b1;
      end else if (run_end) begin
        rd_active <= 1'b0;
      end else if (rd_active) begin
        rd_index <= rd_index - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Backward branch metrics
  // ===========================================================================
  typedef struct packed {
    logic                 last;
    logic                 win_end;
    logic [SUB_IDX_W-1:0] sub;
  } bwd_tag_t;

  branch_t    [PATHS-1:0] bwd_branch;
  logic                   bwd_valid;
  bwd_tag_t               bwd_tag;
  pair_side_t             bwd_side;

  ptd_siso_bmu u_bwd_bmu (
      .clk   (clk),
      .en    (en),
      .label (label),
      .lsa   (data_word.lsa),
      .lp    (data_word.lp),
      .branch(bwd_branch)
  );

  assign beta_load = rd_active & rd_first;

  always_ff @(posedge clk) begin
    if (!rst_n) bwd_valid <= 1'b0;
    else if (en) bwd_valid <= rd_active;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      bwd_tag.last    <= rd_index == '0;
      bwd_tag.win_end <= (rd_index == '0) & (rd_sub == sub_last);
      bwd_tag.sub     <= rd_sub;
      bwd_side.lsa    <= data_word.lsa;
      bwd_side.pass   <= data_word.pass;
    end
  end

  // ===========================================================================
  // Backward recursion
  // ===========================================================================
  metric_vec_t bwd_metric;
  metric_vec_t bwd_next;

  ptd_siso_bwd u_bwd (
      .clk        (clk),
      .en         (en),
      .load       (beta_load),
      .load_metric(bend_hold),
      .update     (bwd_valid),
      .branch     (bwd_branch),
      .metric     (bwd_metric),
      .next       (bwd_next)
  );

  // Beta at the first step of each sub-window
  logic                        bstart_pending;
  logic        [SUB_IDX_W-1:0] bstart_sub;
  metric_vec_t                 bstart_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bstart_pending <= 1'b0;
      bstart_valid   <= 1'b0;
    end else if (en) begin
      bstart_pending <= bwd_valid & bwd_tag.last;
      bstart_valid   <= bstart_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      bstart_sub <= bwd_tag.sub;
      bstart_raw <= bwd_next;
      bstart_idx <= SUBWIN_IDX_W'(bstart_sub);
      bstart_vec <= normalise(bstart_raw);
    end
  end

  // ===========================================================================
  // LLR and output
  // ===========================================================================
  logic             app_valid;
  logic             app_last;
  app_t       [1:0] app_lapp;
  app_t       [1:0] app_le;
  pair_pass_t       app_pass;

  ptd_siso_llr u_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .label    (label),
      .in_valid (bwd_valid),
      .in_last  (bwd_tag.win_end),
      .alpha    (alpha_word),
      .beta     (bwd_metric),
      .branch   (bwd_branch),
      .in_side  (bwd_side),
      .out_valid(app_valid),
      .out_last (app_last),
      .out_lapp (app_lapp),
      .out_le   (app_le),
      .out_pass (app_pass)
  );

  ptd_siso_scale u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .scale    (scale),
      .in_valid (app_valid),
      .in_last  (app_last),
      .in_lapp  (app_lapp),
      .in_le    (app_le),
      .in_pass  (app_pass),
      .out_valid(out_valid),
      .out_last (done),
      .out_addr (out_addr),
      .out_entry(out_entry),
      .out_soft (out_soft),
      .out_flip (out_flip)
  );

  assign done_take = en & done;

endmodule
