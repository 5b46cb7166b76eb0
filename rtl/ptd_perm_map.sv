// =============================================================================
// ptd_perm_map.sv : bit address to sub-bank and row
// =============================================================================

module ptd_perm_map
  import ptd_pkg::*;
#(
    parameter int unsigned PAIR_W    = K_W - 1,
    parameter int unsigned SUBBANK_W = $clog2(EXT_SUBBANKS)
) (
    input  logic [      K_W-1:0]             addr,
    input  logic [EXT_BANKS-1:0][PAIR_W-1:0] bank_start,
    output logic [SUBBANK_W-1:0]             subbank,
    output logic [EXT_ROW_W-1:0]             row
);

  localparam int unsigned BANK_W = $clog2(EXT_BANKS);

  logic [BANK_W-1:0] bank;
  logic [PAIR_W-1:0] pair;

  assign pair = addr[K_W-1:1];

  // Bank starts rise with the bank index and an empty bank repeats the start
  // of the next one, so the highest start not above the pair wins.
  always_comb begin
    bank = '0;
    for (int b = 1; b < EXT_BANKS; b++) begin
      if (pair >= bank_start[b]) bank = BANK_W'(b);
    end
  end

  assign row     = EXT_ROW_W'(pair - bank_start[bank]);
  assign subbank = {bank, addr[0]};

endmodule
