// =============================================================================
// ptd_ext_store.sv : extrinsic banks and hard-decision and soft-output sets
// =============================================================================

module ptd_ext_store
  import ptd_pkg::*;
#(
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptd_bank_if.store    banks,
    ptd_hd_rd_if.store   crc_rd,
    ptd_hd_rd_if.store   out_rd,
    ptd_soft_rd_if.store soft_rd
);

  // The banks and the sets are laid out as separate pieces. A port of one
  // modport cannot be passed on as another, so the bank port is copied into
  // an instance of its own that both pieces share.
  ptd_bank_if pieces ();

  assign pieces.rd_en      = banks.rd_en;
  assign pieces.rd_row     = banks.rd_row;
  assign banks.rd_entry    = pieces.rd_entry;
  assign pieces.wr_en      = banks.wr_en;
  assign pieces.wr_row     = banks.wr_row;
  assign pieces.wr_pair    = banks.wr_pair;
  assign pieces.wr_entry   = banks.wr_entry;
  assign pieces.wr_soft    = banks.wr_soft;
  assign pieces.wr_set     = banks.wr_set;
  assign banks.wr_busy     = pieces.wr_busy;
  assign pieces.k          = banks.k;
  assign pieces.bank_start = banks.bank_start;

  ptd_ext_banks u_banks (
      .clk  (clk),
      .banks(pieces.banks)
  );

  ptd_ext_sets #(
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_sets (
      .clk    (clk),
      .rst_n  (rst_n),
      .banks  (pieces.sets),
      .crc_rd (crc_rd),
      .out_rd (out_rd),
      .soft_rd(soft_rd)
  );

endmodule
