// =============================================================================
// ptd_enc_inbuf.sv : double-buffered encoder input bits
// =============================================================================

// Each beat of input bits is kept once in natural order and twice split into
// eight banks by bit address mod 8. Bit c(256 r + 8 i + b) is bit i of row r
// in bank b.
module ptd_enc_inbuf
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,

    // beat writes from the load stage
    input logic     we,
    input in_addr_t waddr,
    input beat_t    wdata,

    // natural-order rows for constituent 1
    input  logic     nat_re,
    input  in_addr_t nat_raddr,
    output beat_t    nat_rdata,

    // bank rows for the permuted lanes
    input  logic     [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_re,
    input  in_addr_t [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_raddr,
    output logic     [IN_COPIES-1:0][IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_rdata
);

  // ===========================================================================
  // Natural order
  // ===========================================================================
  ptd_ram_1r1w #(
      .WIDTH(IN_BEAT_BITS),
      .DEPTH(IN_DEPTH)
  ) u_natural (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (nat_re),
      .raddr(nat_raddr),
      .rdata(nat_rdata)
  );

  // ===========================================================================
  // Bank copies
  // ===========================================================================
  logic [IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_wdata;

  always_comb begin
    for (int bank = 0; bank < IN_BANKS; bank++) begin
      for (int i = 0; i < IN_BANK_BITS; i++) begin
        bank_wdata[bank][i] = wdata[IN_BANKS*i+bank];
      end
    end
  end

  for (genvar copy = 0; copy < IN_COPIES; copy++) begin : g_copy
    for (genvar bank = 0; bank < IN_BANKS; bank++) begin : g_bank
      ptd_ram_1r1w #(
          .WIDTH(IN_BANK_BITS),
          .DEPTH(IN_DEPTH)
      ) u_bank (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(bank_wdata[bank]),
          .re   (bank_re[copy][bank]),
          .raddr(bank_raddr[copy][bank]),
          .rdata(bank_rdata[copy][bank])
      );
    end
  end

endmodule
