// =============================================================================
// ptd_ext_banks_flat.sv : flat-port wrapper of ptd_ext_banks for layout
// =============================================================================

module ptd_ext_banks_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic [EXT_SUBBANKS-1:0] banks_rd_en,
    input logic [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] banks_rd_row,
    output ext_entry_t [EXT_SUBBANKS-1:0] banks_rd_entry,
    input logic [EXT_SUBBANKS-1:0] banks_wr_en,
    input logic [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] banks_wr_row,
    input ext_entry_t [EXT_SUBBANKS-1:0] banks_wr_entry
);

  ptd_bank_if banks ();

  assign banks.rd_en = banks_rd_en;
  assign banks.rd_row = banks_rd_row;
  assign banks_rd_entry = banks.rd_entry;
  assign banks.wr_en = banks_wr_en;
  assign banks.wr_row = banks_wr_row;
  assign banks.wr_entry = banks_wr_entry;

  ptd_ext_banks u_ext_banks (
      .clk  (clk),
      .banks(banks.banks)
  );

endmodule
