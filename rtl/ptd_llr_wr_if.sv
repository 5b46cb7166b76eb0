// =============================================================================
// ptd_llr_wr_if.sv : channel-store load port
// =============================================================================

// Rows are written whole. The loader takes a free half, writes its rows and
// tail LLRs, and marks it loaded; the decode stage frees it again. With copy
// set, every row also goes to the other half, which must be free as well.
interface ptd_llr_wr_if;
  import ptd_pkg::*;

  // row write
  logic                               we;
  logic                               half;
  logic [CH_BANK_W-1:0]               bank;
  logic [ CH_ROW_W-1:0]               row;
  logic [CH_DATA_W-1:0]               data;
  logic                               copy;

  // row read-back for repetition and HARQ write-back
  logic                               re;
  logic                               rhalf;
  logic [CH_BANK_W-1:0]               rbank;
  logic [ CH_ROW_W-1:0]               rrow;
  logic [CH_DATA_W-1:0]               rdata;

  // tail LLRs in circular-buffer order, registers
  logic                               tail_we;
  logic [TAIL_LLRS-1:0][LLR_IN_W-1:0] tail;

  // half ownership
  logic [          1:0]               free;
  logic                               loaded;

  modport load(
      output we,
      output half,
      output bank,
      output row,
      output data,
      output copy,
      output re,
      output rhalf,
      output rbank,
      output rrow,
      input rdata,
      output tail_we,
      output tail,
      input free,
      output loaded
  );
  modport store(
      input we,
      input half,
      input bank,
      input row,
      input data,
      input copy,
      input re,
      input rhalf,
      input rbank,
      input rrow,
      output rdata,
      input tail_we,
      input tail,
      output free,
      input loaded
  );
endinterface
