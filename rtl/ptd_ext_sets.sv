// =============================================================================
// ptd_ext_sets.sv : hard-decision and soft-output sets of the store
// =============================================================================

module ptd_ext_sets
  import ptd_pkg::*;
#(
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptd_bank_if.sets     banks,
    ptd_hd_rd_if.store   crc_rd,
    ptd_hd_rd_if.store   out_rd,
    ptd_soft_rd_if.store soft_rd
);

  localparam int unsigned PAIR_W = K_W - 1;
  localparam int unsigned HD_BITS = 32;
  localparam int unsigned HD_BIT_W = $clog2(HD_BITS);
  // A slice starts at a 32-pair boundary below its first pair, so the last
  // pair of a full slice can reach group 12.
  localparam int unsigned HD_GROUPS = (HD_BITS - 1 + EXT_ROWS - 1) / HD_BITS + 1;
  localparam int unsigned HD_GRP_W = $clog2(HD_GROUPS);
  localparam int unsigned SETS = 2;

  // ===========================================================================
  // Geometry of each output set
  // ===========================================================================
  // Each set keeps the geometry of the job that last wrote it, because the
  // output stage reads a set after the next job has taken over the banks.
  k_t   [SETS-1:0]                            set_k;
  logic [SETS-1:0][EXT_BANKS-1:0][PAIR_W-1:0] set_start;
  logic                                       wr_any;

  assign wr_any = banks.wr_en != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_k     <= '0;
      set_start <= '0;
    end else if (wr_any) begin
      set_k[banks.wr_set]     <= banks.k;
      set_start[banks.wr_set] <= banks.bank_start;
    end
  end

  // ===========================================================================
  // Hard-decision sets
  // ===========================================================================
  // Pair p of sub-bank s sits at bit p mod 32 of group p/32 - bank_start/32,
  // so any 64-bit word in natural order takes one group from each slice. Each
  // reader has its own copy of the sets.
  logic [EXT_SUBBANKS-1:0][HD_GRP_W-1:0] hd_group_of;
  logic [EXT_SUBBANKS-1:0][HD_BIT_W-1:0] hd_bit_of;
  logic [EXT_SUBBANKS-1:0]               hd_value;

  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      hd_group_of[s] =
          hd_group(banks.wr_pair[s][PAIR_W-1:HD_BIT_W], banks.bank_start[s/2][PAIR_W-1:HD_BIT_W]);
      hd_bit_of[s] = banks.wr_pair[s][HD_BIT_W-1:0];
      hd_value[s] = banks.wr_entry[s].hd;
    end
  end

  function automatic logic [HD_GRP_W-1:0] hd_group(input logic [PAIR_W-HD_BIT_W-1:0] pair_group,
                                                   input logic [PAIR_W-HD_BIT_W-1:0] start_group);
    return HD_GRP_W'(pair_group - start_group);
  endfunction

  // Decision write register
  // Each decision bit drives a column of every macro of its slice in both
  // copies, so the write is taken a cycle late from one flop. The ports
  // bypass the late write to a read of the same row.
  logic [EXT_SUBBANKS-1:0]               hd_wr_en;
  logic                                  hd_wr_set;
  logic [EXT_SUBBANKS-1:0][HD_GRP_W-1:0] hd_wr_group;
  logic [EXT_SUBBANKS-1:0][HD_BIT_W-1:0] hd_wr_bit;
  logic [EXT_SUBBANKS-1:0]               hd_wr_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hd_wr_en <= '0;
    end else begin
      hd_wr_en <= banks.wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_any) begin
      hd_wr_set   <= banks.wr_set;
      hd_wr_group <= hd_group_of;
      hd_wr_bit   <= hd_bit_of;
      hd_wr_value <= hd_value;
    end
  end

  ptd_ext_hd_port #(
      .HD_GROUPS(HD_GROUPS)
  ) u_crc_port (
      .clk      (clk),
      .wr_en    (hd_wr_en),
      .wr_set   (hd_wr_set),
      .wr_group (hd_wr_group),
      .wr_bit   (hd_wr_bit),
      .wr_hd    (hd_wr_value),
      .set_k    (set_k),
      .set_start(set_start),
      .re       (crc_rd.re),
      .set      (crc_rd.set),
      .word     (crc_rd.word),
      .data     (crc_rd.data)
  );

  ptd_ext_hd_port #(
      .HD_GROUPS(HD_GROUPS)
  ) u_out_port (
      .clk      (clk),
      .wr_en    (hd_wr_en),
      .wr_set   (hd_wr_set),
      .wr_group (hd_wr_group),
      .wr_bit   (hd_wr_bit),
      .wr_hd    (hd_wr_value),
      .set_k    (set_k),
      .set_start(set_start),
      .re       (out_rd.re),
      .set      (out_rd.set),
      .word     (out_rd.word),
      .data     (out_rd.data)
  );

  // ===========================================================================
  // Soft-output sets
  // ===========================================================================
  if (SOFT_OUT_EN) begin : g_soft
    ptd_ext_soft u_soft (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_en     (banks.wr_en),
        .wr_pair   (banks.wr_pair),
        .wr_soft   (banks.wr_soft),
        .wr_set    (banks.wr_set),
        .bank_start(banks.bank_start),
        .set_k     (set_k),
        .set_start (set_start),
        .wr_busy   (banks.wr_busy),
        .soft_rd   (soft_rd)
    );
  end else begin : g_no_soft
    assign banks.wr_busy = 1'b0;
    assign soft_rd.busy  = 1'b0;
    assign soft_rd.valid = 1'b0;
    assign soft_rd.data  = '0;
    assign soft_rd.last  = 1'b0;
  end

endmodule
