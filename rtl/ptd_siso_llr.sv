// =============================================================================
// ptd_siso_llr.sv : radix-4 a posteriori LLR of a step pair
// =============================================================================

module ptd_siso_llr
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    en,
    input  label_t      [PATHS-1:0] label,
    input  logic                    in_valid,
    input  logic                    in_last,
    input  metric_vec_t             alpha,
    input  metric_vec_t             beta,
    input  branch_t     [PATHS-1:0] branch,
    input  pair_side_t              in_side,
    output logic                    out_valid,
    output logic                    out_last,
    output app_t        [      1:0] out_lapp,
    output app_t        [      1:0] out_le,
    output pair_pass_t              out_pass
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned SLICE = 4;

  function automatic path_metric_t max2(input path_metric_t a, input path_metric_t b);
    return (a >= b) ? a : b;
  endfunction

  function automatic path_metric_t max4(input path_metric_t [SLICE-1:0] v);
    return max2(max2(v[0], v[1]), max2(v[2], v[3]));
  endfunction

  // ===========================================================================
  // Stage 1: path metrics
  // ===========================================================================
  // The difference to state 0 is exact because the spread stays under 512,
  // so the sums below need no modulo compare. The 10-bit differences and the
  // 12-bit sum share one stage.
  logic                     sum_valid;
  logic                     sum_last;
  metric_vec_t              alpha_rel;
  metric_vec_t              beta_rel;
  path_metric_t [PATHS-1:0] sum_metric;
  pair_side_t               sum_side;

  assign alpha_rel = normalise(alpha);
  assign beta_rel  = normalise(beta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_last  <= 1'b0;
    end else if (en) begin
      sum_valid <= in_valid;
      sum_last  <= in_valid & in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int path = 0; path < PATHS; path++) begin
        sum_metric[path] <= PATH_METRIC_W'($signed(alpha_rel[path_src(path)])) +
            PATH_METRIC_W'(branch[path]) + PATH_METRIC_W'($signed(beta_rel[path_dst(path)]));
      end
      sum_side <= in_side;
    end
  end

  // ===========================================================================
  // Stage 2: split by input bit, first two max levels
  // ===========================================================================
  // Groups 0 and 1 take the even-step paths with u0 = 0 and u0 = 1, groups 2
  // and 3 the odd-step paths by u1. From one state the two values of a0 (or of
  // a1 after a given a0) carry opposite input bits, so one label bit sorts each
  // pair of paths.
  path_metric_t [3:0][GROUP-1:0] member;

  always_comb begin
    for (int state = 0; state < STATES; state++) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        logic [PATH_W-1:0] even_path;
        logic [PATH_W-1:0] odd_path;
        even_path = PATH_W'(state << 2 | bit_value);
        odd_path  = PATH_W'(state << 2 | bit_value << 1);
        if (!label[even_path].u0) begin
          member[0][2*state+bit_value] = sum_metric[even_path];
          member[1][2*state+bit_value] = sum_metric[even_path|2];
        end else begin
          member[0][2*state+bit_value] = sum_metric[even_path|2];
          member[1][2*state+bit_value] = sum_metric[even_path];
        end
        if (!label[odd_path].u1) begin
          member[2][2*state+bit_value] = sum_metric[odd_path];
          member[3][2*state+bit_value] = sum_metric[odd_path|1];
        end else begin
          member[2][2*state+bit_value] = sum_metric[odd_path|1];
          member[3][2*state+bit_value] = sum_metric[odd_path];
        end
      end
    end
  end

  logic                          part_valid;
  logic                          part_last;
  path_metric_t [3:0][SLICE-1:0] part_max;
  pair_side_t                    part_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      part_last  <= 1'b0;
    end else if (en) begin
      part_valid <= sum_valid;
      part_last  <= sum_last;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int group = 0; group < 4; group++) begin
        for (int slice = 0; slice < SLICE; slice++) begin
          part_max[group][slice] <= max4(member[group][SLICE*slice+:SLICE]);
        end
      end
      part_side <= sum_side;
    end
  end

  // ===========================================================================
  // Stage 3: last two max levels
  // ===========================================================================
  logic               best_valid;
  logic               best_last;
  path_metric_t [3:0] best;
  pair_side_t         best_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
      best_last  <= 1'b0;
    end else if (en) begin
      best_valid <= part_valid;
      best_last  <= part_last;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int group = 0; group < 4; group++) best[group] <= max4(part_max[group]);
      best_side <= part_side;
    end
  end

  // ===========================================================================
  // Stage 4: Lapp and Le
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else if (en) begin
      out_valid <= best_valid;
      out_last  <= best_last;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int step = 0; step < 2; step++) begin
        out_lapp[step] <= APP_W'(best[2*step]) - APP_W'(best[2*step+1]);
        out_le[step] <= APP_W'(best[2*step]) - APP_W'(best[2*step+1]) - APP_W'(best_side.lsa[step]);
      end
      out_pass <= best_side.pass;
    end
  end

endmodule
