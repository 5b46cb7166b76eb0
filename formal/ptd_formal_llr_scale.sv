// =============================================================================
// ptd_formal_llr_scale.sv : LLR and scaling stages of an engine, for proofs
// =============================================================================

// The outputs of the LLR stage feed only the scaling stage, wired as in
// ptd_siso_engine, so an equivalence of this pair holds inside the engine.
module ptd_formal_llr_scale
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  en,
    input  label_t      [  PATHS-1:0]             label,
    input  logic                                  in_valid,
    input  logic                                  in_last,
    input  metric_vec_t                           alpha,
    input  metric_vec_t                           beta,
    input  branch_t     [  PATHS-1:0]             branch,
    input  pair_side_t                            in_side,
    input  logic        [SCALE_W-1:0]             scale,
    output logic                                  out_valid,
    output logic                                  out_last,
    output logic        [        1:0][   K_W-1:0] out_addr,
    output ext_entry_t  [        1:0]             out_entry,
    output logic        [        1:0][SOFT_W-1:0] out_soft,
    output logic        [        1:0]             out_flip
);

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
      .in_valid (in_valid),
      .in_last  (in_last),
      .alpha    (alpha),
      .beta     (beta),
      .branch   (branch),
      .in_side  (in_side),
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
      .out_last (out_last),
      .out_addr (out_addr),
      .out_entry(out_entry),
      .out_soft (out_soft),
      .out_flip (out_flip)
  );

endmodule
