// =============================================================================
// ptd_siso_labels.sv : two-step branch labels from the polynomials
// =============================================================================

module ptd_siso_labels
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                load,
    // Tap 0 of the feedback polynomial is always set and takes no part.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [POLY_W-1:0] poly_fb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [POLY_W-1:0] poly_ff,
    output label_t [ PATHS-1:0] label
);

  label_t [PATHS-1:0] label_next;

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      logic [STATE_W-1:0] state;
      logic a0, a1, r1, r2, r3;
      state = STATE_W'(path_src(path));
      a0 = path[1];
      a1 = path[0];
      r1 = state[0];
      r2 = state[1];
      r3 = state[2];

      // even step from {r1, r2, r3}
      label_next[path].u0 = a0 ^ (poly_fb[1] & r1) ^ (poly_fb[2] & r2) ^ (poly_fb[3] & r3);
      label_next[path].p0 = (poly_ff[0] & a0) ^ (poly_ff[1] & r1) ^ (poly_ff[2] & r2) ^
          (poly_ff[3] & r3);

      // odd step from {a0, r1, r2}
      label_next[path].u1 = a1 ^ (poly_fb[1] & a0) ^ (poly_fb[2] & r1) ^ (poly_fb[3] & r2);
      label_next[path].p1 = (poly_ff[0] & a1) ^ (poly_ff[1] & a0) ^ (poly_ff[2] & r1) ^
          (poly_ff[3] & r2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) label <= '0;
    else if (load) label <= label_next;
  end

endmodule
