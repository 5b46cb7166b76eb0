// =============================================================================
// ptd_ext_hd_port.sv : hard-decision set copy with natural-order word read
// =============================================================================

module ptd_ext_hd_port
  import ptd_pkg::*;
#(
    parameter int unsigned HD_GROUPS = 13,
    parameter int unsigned PAIR_W    = K_W - 1,
    parameter int unsigned WORD_W    = $clog2(K_MAX / 64),
    parameter int unsigned HD_GRP_W  = $clog2(HD_GROUPS)
) (
    input logic clk,

    // decision writes, one per slice
    input logic [EXT_SUBBANKS-1:0]               wr_en,
    input logic                                  wr_set,
    input logic [EXT_SUBBANKS-1:0][HD_GRP_W-1:0] wr_group,
    input logic [EXT_SUBBANKS-1:0][         4:0] wr_bit,
    input logic [EXT_SUBBANKS-1:0]               wr_hd,

    input k_t   [1:0]                            set_k,
    input logic [1:0][EXT_BANKS-1:0][PAIR_W-1:0] set_start,

    // word read, data one cycle after re
    input  logic              re,
    input  logic              set,
    input  logic [WORD_W-1:0] word,
    output logic [      63:0] data
);

  localparam int unsigned PAIRS = 32;
  localparam int unsigned PAIR_IDX = $clog2(PAIRS);
  localparam int unsigned BANK_W = $clog2(EXT_BANKS);
  localparam int unsigned GROUP_W = PAIR_W - PAIR_IDX;
  localparam int unsigned RAM_DEPTH = 2 << HD_GRP_W;
  localparam int unsigned RAM_ADDR_W = HD_GRP_W + 1;

  logic [   EXT_BANKS-1:0][    PAIR_W-1:0] start;
  logic [EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] slice_addr;
  logic [EXT_SUBBANKS-1:0]                 slice_valid;
  logic [EXT_SUBBANKS-1:0]                 slice_valid_q;
  logic [EXT_SUBBANKS-1:0][     PAIRS-1:0] slice_word;
  logic [EXT_SUBBANKS-1:0][     PAIRS-1:0] slice_data;
  logic [EXT_SUBBANKS-1:0]                 bypass;
  logic [EXT_SUBBANKS-1:0]                 bypass_q;
  logic [EXT_SUBBANKS-1:0][           4:0] bypass_bit_q;
  logic [EXT_SUBBANKS-1:0]                 bypass_hd_q;
  logic [   EXT_BANKS-1:0][     PAIRS-1:0] in_bank;
  logic [       PAIRS-1:0]                 in_block;
  logic [       PAIRS-1:0]                 in_block_q;
  logic [       PAIRS-1:0][    BANK_W-1:0] pair_bank;
  logic [       PAIRS-1:0][    BANK_W-1:0] pair_bank_q;

  assign start = set_start[set];

  // ===========================================================================
  // Slice RAMs
  // ===========================================================================
  // Slice s holds the decisions of sub-bank s, one 32-pair group a row and
  // one row range per set. Each decision is a masked one-bit write.
  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      logic [GROUP_W-1:0] group;
      group          = GROUP_W'(word) - start[s/2][PAIR_W-1:PAIR_IDX];
      slice_valid[s] = group < GROUP_W'(HD_GROUPS);
      slice_addr[s]  = {set, group[HD_GRP_W-1:0]};
      bypass[s]      = wr_en[s] && {wr_set, wr_group[s]} == slice_addr[s];
    end
  end

  for (genvar s = 0; s < EXT_SUBBANKS; s++) begin : g_slice
    ptd_ram_1r1w_mask #(
        .WIDTH(PAIRS),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (wr_en[s]),
        .waddr({wr_set, wr_group[s]}),
        .wmask(PAIRS'(1) << wr_bit[s]),
        .wdata({PAIRS{wr_hd[s]}}),
        .re   (re),
        .raddr(slice_addr[s]),
        .rdata(slice_word[s])
    );
  end

  // Write bypass
  // The writes arrive a cycle late from the store's register, so a read in
  // the cycle of a write to its row takes the new bit from the bypass. A read
  // then sees every decision written up to the cycle before it.
  always_ff @(posedge clk) begin
    if (re) begin
      bypass_q     <= bypass;
      bypass_bit_q <= wr_bit;
      bypass_hd_q  <= wr_hd;
    end
  end

  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      slice_data[s] = slice_word[s];
      if (bypass_q[s]) slice_data[s][bypass_bit_q[s]] = bypass_hd_q[s];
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

  // The word geometry is taken with the read, so data holds until the next
  // read even when the set is rewritten meanwhile
  always_ff @(posedge clk) begin
    if (re) begin
      slice_valid_q <= slice_valid;
      in_block_q    <= in_block;
      pair_bank_q   <= pair_bank;
    end
  end

  // ===========================================================================
  // Word assembly
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      for (int parity = 0; parity < 2; parity++) begin
        data[2*i+parity] = in_block_q[i] && slice_valid_q[2*pair_bank_q[i]+parity] &&
            slice_data[2*pair_bank_q[i]+parity][i];
      end
    end
  end

endmodule
