// =============================================================================
// ptd_siso_fwd.sv : forward radix-4 state-metric recursion
// =============================================================================

module ptd_siso_fwd
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                    clk,
    input  logic                    en,
    input  logic                    load,
    input  metric_vec_t             load_metric,
    input  logic                    update,
    input  branch_t     [PATHS-1:0] branch,
    output metric_vec_t             metric
);

  metric_vec_t next;

  // Fixed predecessor wiring
  for (genvar state = 0; state < STATES; state++) begin : g_state
    metric_t [RADIX-1:0] pred_metric;
    branch_t [RADIX-1:0] pred_branch;

    for (genvar cand = 0; cand < RADIX; cand++) begin : g_cand
      assign pred_metric[cand] = metric[path_src(fwd_path(state, cand))];
      assign pred_branch[cand] = branch[fwd_path(state, cand)];
    end

    ptd_siso_acs4 u_acs (
        .metric(pred_metric),
        .branch(pred_branch),
        .best  (next[state])
    );
  end

  always_ff @(posedge clk) begin
    if (en) begin
      if (load) metric <= load_metric;
      else if (update) metric <= next;
    end
  end

endmodule
