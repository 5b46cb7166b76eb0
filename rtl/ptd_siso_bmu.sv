// =============================================================================
// ptd_siso_bmu.sv : two-step branch metrics of one step pair
// =============================================================================

module ptd_siso_bmu
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                clk,
    input  logic                en,
    input  label_t  [PATHS-1:0] label,
    input  ext_t    [      1:0] lsa,
    input  llr_ch_t [      1:0] lp,
    output branch_t [PATHS-1:0] branch
);

  // Step metrics indexed by {u, p}
  gamma_t [1:0][3:0] gamma;

  always_comb begin
    for (int step = 0; step < 2; step++) begin
      gamma[step][0] = GAMMA_W'(lsa[step]) + GAMMA_W'(lp[step]);
      gamma[step][1] = GAMMA_W'(lsa[step]);
      gamma[step][2] = GAMMA_W'(lp[step]);
      gamma[step][3] = '0;
    end
  end

  // Path sums
  always_ff @(posedge clk) begin
    if (en) begin
      for (int path = 0; path < PATHS; path++) begin
        branch[path] <= BRANCH_W'(gamma[0][{label[path].u0, label[path].p0}]) +
            BRANCH_W'(gamma[1][{label[path].u1, label[path].p1}]);
      end
    end
  end

endmodule
