// =============================================================================
// ptd_ext_hd_port.sv : natural-order word read of a hard-decision set
// =============================================================================

module ptd_ext_hd_port
  import ptd_pkg::*;
#(
    parameter int unsigned HD_GROUPS = 13,
    parameter int unsigned PAIR_W    = K_W - 1,
    parameter int unsigned WORD_W    = $clog2(K_MAX / 64)
) (
    input logic clk,

    input logic [1:0][EXT_SUBBANKS-1:0][HD_GROUPS-1:0][31:0] hd_bits,
    input k_t   [1:0]                                        set_k,
    input logic [1:0][   EXT_BANKS-1:0][   PAIR_W-1:0]       set_start,

    input  logic              re,
    input  logic              set,
    input  logic [WORD_W-1:0] word,
    output logic [      63:0] data
);

  localparam int unsigned PAIRS = 32;
  localparam int unsigned PAIR_IDX = $clog2(PAIRS);
  localparam int unsigned BANK_W = $clog2(EXT_BANKS);
  localparam int unsigned GROUP_W = PAIR_W - PAIR_IDX;

  logic [   EXT_BANKS-1:0][PAIR_W-1:0] start;
  logic [EXT_SUBBANKS-1:0][ PAIRS-1:0] slice_word;
  logic [   EXT_BANKS-1:0][ PAIRS-1:0] in_bank;
  logic [       PAIRS-1:0]             in_block;
  logic [       PAIRS-1:0][BANK_W-1:0] pair_bank;
  logic [            63:0]             assembled;

  assign start = set_start[set];

  // ===========================================================================
  // One group from every slice
  // ===========================================================================
  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      logic [GROUP_W-1:0] group;
      group = GROUP_W'(word) - start[s/2][PAIR_W-1:PAIR_IDX];
      slice_word[s] = (group < GROUP_W'(HD_GROUPS)) ? hd_bits[set][s][group] : '0;
    end
  end

  // ===========================================================================
  // Bank of each pair in the word
  // ===========================================================================
  // Pair 32 word + i lies in bank b from bank_start[b] on, so each bank start
  // becomes a threshold on i.
  function automatic logic [PAIRS-1:0] from_pair(input logic [PAIR_W-1:0] first,
                                                 input logic [WORD_W-1:0] word_index);
    logic signed [PAIR_W+1:0] offset;
    logic        [ PAIRS-1:0] mask;
    offset = $signed({2'b00, first}) - $signed({2'b00, word_index, PAIR_IDX'(0)});
    mask   = '0;
    for (int i = 0; i < PAIRS; i++) begin
      mask[i] = offset <= $signed((PAIR_W + 2)'(i));
    end
    return mask;
  endfunction

  always_comb begin
    for (int b = 0; b < EXT_BANKS; b++) begin
      in_bank[b] = from_pair(start[b], word);
    end
    in_block = ~from_pair(set_k[set][K_W-1:1], word);
    for (int i = 0; i < PAIRS; i++) begin
      pair_bank[i] = '0;
      for (int b = 1; b < EXT_BANKS; b++) begin
        if (in_bank[b][i]) pair_bank[i] = BANK_W'(b);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      for (int parity = 0; parity < 2; parity++) begin
        assembled[2*i+parity] = in_block[i] && slice_word[2*pair_bank[i]+parity][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (re) data <= assembled;
  end

endmodule
