// =============================================================================
// ptd_siso_scale.sv : extrinsic scaling, decisions and soft output
// =============================================================================

module ptd_siso_scale
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 en,
    input  logic       [SCALE_W-1:0]             scale,
    input  logic                                 in_valid,
    input  logic                                 in_last,
    input  app_t       [        1:0]             in_lapp,
    input  app_t       [        1:0]             in_le,
    input  pair_pass_t                           in_pass,
    output logic                                 out_valid,
    output logic                                 out_last,
    output logic       [        1:0][   K_W-1:0] out_addr,
    output ext_entry_t [        1:0]             out_entry,
    output logic       [        1:0][SOFT_W-1:0] out_soft,
    output logic       [        1:0]             out_flip
);

  typedef logic signed [EXT_PROD_W-1:0] product_t;

  // ===========================================================================
  // Stage 1: product, decision and soft value
  // ===========================================================================
  logic                       prod_valid;
  logic                       prod_last;
  product_t [1:0]             product;
  logic     [1:0]             prod_hd;
  logic     [1:0]             prod_flip;
  logic     [1:0][SOFT_W-1:0] prod_soft;
  llr_ch_t  [1:0]             prod_ls;
  logic     [1:0][   K_W-1:0] prod_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
      prod_last  <= 1'b0;
    end else if (en) begin
      prod_valid <= in_valid;
      prod_last  <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int step = 0; step < 2; step++) begin
        product[step]   <= EXT_PROD_W'(in_le[step]) * EXT_PROD_W'($signed({1'b0, scale}));
        prod_hd[step]   <= in_lapp[step][APP_W-1];
        prod_flip[step] <= in_lapp[step][APP_W-1] ^ in_pass.hd[step];
        if (in_lapp[step] > app_t'(SOFT_SAT)) prod_soft[step] <= SOFT_W'(SOFT_SAT);
        else if (in_lapp[step] < -app_t'(SOFT_SAT)) prod_soft[step] <= SOFT_W'(-SOFT_SAT);
        else prod_soft[step] <= SOFT_W'(in_lapp[step]);
      end
      prod_ls   <= in_pass.ls;
      prod_addr <= in_pass.addr;
    end
  end

  // ===========================================================================
  // Stage 2: rounding and saturation
  // ===========================================================================
  product_t [1:0] rounded;

  always_comb begin
    for (int step = 0; step < 2; step++) rounded[step] = (product[step] + product_t'(8)) >>> 4;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else if (en) begin
      out_valid <= prod_valid;
      out_last  <= prod_valid & prod_last;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int step = 0; step < 2; step++) begin
        out_entry[step].ls <= prod_ls[step];
        out_entry[step].hd <= prod_hd[step];
        if (rounded[step] > product_t'(EXT_SAT)) out_entry[step].ext <= ext_t'(EXT_SAT);
        else if (rounded[step] < -product_t'(EXT_SAT)) out_entry[step].ext <= ext_t'(-EXT_SAT);
        else out_entry[step].ext <= ext_t'(rounded[step]);
      end
      out_addr <= prod_addr;
      out_soft <= prod_soft;
      out_flip <= prod_flip;
    end
  end

endmodule
