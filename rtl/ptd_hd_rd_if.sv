// =============================================================================
// ptd_hd_rd_if.sv : hard-decision word read
// =============================================================================

// Word w of a set holds decisions 64w to 64w + 63, bit k mod 64 for step k.
// Data follows one cycle after re.
interface ptd_hd_rd_if;
  import ptd_pkg::*;

  localparam int unsigned HD_WORD_W = 64;
  localparam int unsigned HD_WORDS = K_MAX / HD_WORD_W;

  logic                        re;
  logic                        set;
  logic [$clog2(HD_WORDS)-1:0] word;
  logic [       HD_WORD_W-1:0] data;

  modport reader(output re, output set, output word, input data);
  modport store(input re, input set, input word, output data);
endinterface
