// =============================================================================
// ptd_llr_store_flat.sv : flat-port wrapper of ptd_llr_store for layout
// =============================================================================

module ptd_llr_store_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load_we,
    input logic load_half,
    input logic load_copy,
    input logic [CH_BANK_W-1:0] load_bank,
    input logic [CH_ROW_W-1:0] load_row,
    input logic [CH_DATA_W-1:0] load_data,
    input logic load_re,
    input logic load_rhalf,
    input logic [CH_BANK_W-1:0] load_rbank,
    input logic [CH_ROW_W-1:0] load_rrow,
    output logic [CH_DATA_W-1:0] load_rdata,
    input logic load_tail_we,
    input logic [TAIL_LLRS-1:0][LLR_IN_W-1:0] load_tail,
    output logic [1:0] load_free,
    input logic load_loaded,
    input logic decode_half,
    input logic [CH_BANKS-1:0] decode_re,
    input logic [CH_BANKS-1:0][CH_ROW_W-1:0] decode_row,
    output logic [CH_BANKS-1:0][CH_DATA_W-1:0] decode_data,
    output logic [TAIL_LLRS-1:0][LLR_IN_W-1:0] decode_tail,
    input logic decode_release_half
);

  ptd_llr_wr_if load ();
  ptd_llr_rd_if decode ();

  assign load.we = load_we;
  assign load.half = load_half;
  assign load.copy = load_copy;
  assign load.bank = load_bank;
  assign load.row = load_row;
  assign load.data = load_data;
  assign load.re = load_re;
  assign load.rhalf = load_rhalf;
  assign load.rbank = load_rbank;
  assign load.rrow = load_rrow;
  assign load_rdata = load.rdata;
  assign load.tail_we = load_tail_we;
  assign load.tail = load_tail;
  assign load_free = load.free;
  assign load.loaded = load_loaded;

  assign decode.half = decode_half;
  assign decode.re = decode_re;
  assign decode.row = decode_row;
  assign decode_data = decode.data;
  assign decode_tail = decode.tail;
  assign decode.release_half = decode_release_half;

  ptd_llr_store u_llr_store (
      .clk(clk),
      .rst_n(rst_n),
      .load(load.store),
      .decode(decode.store)
  );

endmodule
