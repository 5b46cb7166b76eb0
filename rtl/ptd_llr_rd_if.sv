// =============================================================================
// ptd_llr_rd_if.sv : channel-store decoder read port
// =============================================================================

// One read per bank per cycle from the half being decoded, data one cycle
// after the request. The tail LLRs of a half are valid one cycle after half
// names it.
interface ptd_llr_rd_if;
  import ptd_pkg::*;

  logic                                half;
  logic [ CH_BANKS-1:0]                re;
  logic [ CH_BANKS-1:0][ CH_ROW_W-1:0] row;
  logic [ CH_BANKS-1:0][CH_DATA_W-1:0] data;
  logic [TAIL_LLRS-1:0][ LLR_IN_W-1:0] tail;
  logic                                release_half;

  modport decode(output half, output re, output row, input data, input tail, output release_half);
  modport store(input half, input re, input row, output data, output tail, input release_half);
endinterface
