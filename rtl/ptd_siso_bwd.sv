// =============================================================================
// ptd_siso_bwd.sv : backward radix-4 state-metric recursion
// =============================================================================

module ptd_siso_bwd
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                    clk,
    input  logic                    en,
    input  logic                    load,
    input  metric_vec_t             load_metric,
    input  logic                    update,
    input  branch_t     [PATHS-1:0] branch,
    output metric_vec_t             metric,
    output metric_vec_t             next
);

  // Fixed successor wiring
  for (genvar state = 0; state < STATES; state++) begin : g_state
    metric_t [RADIX-1:0] succ_metric;
    branch_t [RADIX-1:0] succ_branch;

    for (genvar cand = 0; cand < RADIX; cand++) begin : g_cand
      assign succ_metric[cand] = metric[path_dst(bwd_path(state, cand))];
      assign succ_branch[cand] = branch[bwd_path(state, cand)];
    end

    ptd_siso_acs4 u_acs (
        .metric(succ_metric),
        .branch(succ_branch),
        .best  (next[state])
    );
  end

  // A load takes priority over the update it meets, because the first pair
  // of a sub-window follows the last pair of the one before it.
  always_ff @(posedge clk) begin
    if (en) begin
      if (load) metric <= load_metric;
      else if (update) metric <= next;
    end
  end

endmodule
