// =============================================================================
// ptd_siso_acs4.sv : radix-4 add-compare-select on modulo metrics
// =============================================================================

module ptd_siso_acs4
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  metric_t [RADIX-1:0] metric,
    input  branch_t [RADIX-1:0] branch,
    output metric_t             best
);

  metric_t [RADIX-1:0] cand;
  logic ge01, ge02, ge03, ge12, ge13, ge23;
  logic [RADIX-1:0] pick;

  function automatic logic mod_ge(input metric_t a, input metric_t b);
    metric_t diff;
    diff = a - b;
    return !diff[METRIC_W-1];
  endfunction

  // Candidates
  always_comb begin
    for (int i = 0; i < RADIX; i++) cand[i] = metric[i] + METRIC_W'(branch[i]);
  end

  // Six modulo compares: a >= b when (a - b) mod 1024 is below 512
  assign ge01 = mod_ge(cand[0], cand[1]);
  assign ge02 = mod_ge(cand[0], cand[2]);
  assign ge03 = mod_ge(cand[0], cand[3]);
  assign ge12 = mod_ge(cand[1], cand[2]);
  assign ge13 = mod_ge(cand[1], cand[3]);
  assign ge23 = mod_ge(cand[2], cand[3]);

  // One-hot select, the lowest index wins a tie
  assign pick[0] = ge01 & ge02 & ge03;
  assign pick[1] = !ge01 & ge12 & ge13;
  assign pick[2] = !ge02 & !ge12 & ge23;
  assign pick[3] = !ge03 & !ge13 & !ge23;

  always_comb begin
    best = '0;
    for (int i = 0; i < RADIX; i++) best |= cand[i] & {METRIC_W{pick[i]}};
  end

endmodule
