// =============================================================================
// ptd_ext_banks.sv : extrinsic sub-banks of the store
// =============================================================================

module ptd_ext_banks
  import ptd_pkg::*;
(
    input logic clk,

    ptd_bank_if.banks banks
);

  for (genvar s = 0; s < EXT_SUBBANKS; s++) begin : g_bank
    ptd_ram_1r1w #(
        .WIDTH(EXT_ENTRY_W),
        .DEPTH(EXT_ROWS)
    ) u_ram (
        .clk  (clk),
        .we   (banks.wr_en[s]),
        .waddr(banks.wr_row[s]),
        .wdata(banks.wr_entry[s]),
        .re   (banks.rd_en[s]),
        .raddr(banks.rd_row[s]),
        .rdata(banks.rd_entry[s])
    );
  end

endmodule
