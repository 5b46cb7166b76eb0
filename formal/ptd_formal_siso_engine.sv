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

endmodule
