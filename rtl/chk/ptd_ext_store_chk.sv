// =============================================================================
// ptd_ext_store_chk.sv : bank map, output-set use and stream handshakes
// =============================================================================

module ptd_ext_store_chk
  import ptd_pkg::*;
#(
    parameter bit          SOFT_OUT_EN = 1'b1,
    parameter int unsigned PAIR_W      = K_W - 1,
    parameter int unsigned WORD_W      = $clog2(K_MAX / 64)
) (
    input logic clk,
    input logic rst_n,

    // writes and geometry
    input logic [EXT_SUBBANKS-1:0]                wr_en,
    input logic [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] wr_row,
    input logic [EXT_SUBBANKS-1:0][   PAIR_W-1:0] wr_pair,
    input logic                                   wr_set,
    input k_t                                     k,
    input logic [   EXT_BANKS-1:0][   PAIR_W-1:0] bank_start,

    // hard-decision ports
    input logic              crc_re,
    input logic              crc_set,
    input logic [WORD_W-1:0] crc_word,
    input logic              out_re,
    input logic              out_set,
    input logic [WORD_W-1:0] out_word,

    // soft stream
    input logic  soft_start,
    input logic  soft_set,
    input logic  soft_busy,
    input logic  soft_valid,
    input logic  soft_ready,
    input beat_t soft_data,
    input logic  soft_last
);

  localparam int unsigned HD_WORDS = K_MAX / 64;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Bank map
  // ===========================================================================
  logic map_error;

  always_comb begin
    int bank;
    int first;
    int limit;
    map_error = 1'b0;
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      bank  = s / 2;
      first = int'(bank_start[bank]);
      limit = (bank == EXT_BANKS - 1) ? int'(k) / 2 : int'(bank_start[bank+1]);
      if (wr_en[s]) begin
        if (int'(wr_pair[s]) < first || int'(wr_pair[s]) >= limit) map_error = 1'b1;
        if (int'(wr_row[s]) != int'(wr_pair[s]) - first) map_error = 1'b1;
      end
    end
  end

  a_map :
  assert property (!map_error)
  else $error("FAIL: write outside the pairs of its bank");

  // ===========================================================================
  // Hard-decision ports
  // ===========================================================================
  a_crc_word :
  assert property (crc_re |-> crc_word < WORD_W'(HD_WORDS))
  else $error("FAIL: CRC read of word %0d", crc_word);

  a_out_word :
  assert property (out_re |-> out_word < WORD_W'(HD_WORDS))
  else $error("FAIL: output read of word %0d", out_word);

  // A read in the cycle of a write into the same set would return the old
  // decision, so the readers never overlap a half-iteration that writes it
  logic [1:0] set_writing;

  always_comb begin
    set_writing = '0;
    if (wr_en != '0) set_writing[wr_set] = 1'b1;
  end

  a_crc_after_write :
  assert property (crc_re |-> !set_writing[crc_set])
  else $error("FAIL: CRC read of set %0d during a write into it", crc_set);

  a_out_after_write :
  assert property (out_re |-> !set_writing[out_set])
  else $error("FAIL: output read of set %0d during a write into it", out_set);

  // ===========================================================================
  // Soft stream
  // ===========================================================================
  logic streamed_set;

  always_ff @(posedge clk) begin
    if (soft_start && !soft_busy) streamed_set <= soft_set;
  end

  a_soft_start :
  assert property (soft_start |-> !soft_busy)
  else $error("FAIL: soft stream started while busy");

  a_soft_hold :
  assert property (soft_valid && !soft_ready |=> soft_valid && $stable(
      soft_data
  ) && $stable(
      soft_last
  ))
  else $error("FAIL: soft beat changed before it was taken");

  a_soft_reserved :
  assert property (soft_busy && wr_en != '0 |-> wr_set != streamed_set)
  else $error("FAIL: write into the soft set being streamed");

  a_soft_end :
  assert property (soft_valid && soft_ready && soft_last |=> !soft_busy)
  else $error("FAIL: soft stream busy after its last beat");

  // The stream FIFO sits inside the soft-output sets, which exist only in
  // builds with soft output, so it is reached by name from the store.
  if (SOFT_OUT_EN) begin : g_soft_fifo
    a_soft_fifo_overflow :
    assert property (ptd_ext_store.u_sets.g_soft.u_soft.ret_valid |->
                     ptd_ext_store.u_sets.g_soft.u_soft.fifo_count < 2'd2 ||
                     ptd_ext_store.u_sets.g_soft.u_soft.fifo_pop)
    else $error("FAIL: soft stream FIFO overflow");

    a_soft_fifo_underflow :
    assert property (ptd_ext_store.u_sets.g_soft.u_soft.fifo_pop |->
                     ptd_ext_store.u_sets.g_soft.u_soft.fifo_count != '0)
    else $error("FAIL: soft stream FIFO underflow");
  end

endmodule

bind ptd_ext_store ptd_ext_store_chk #(
    .SOFT_OUT_EN(SOFT_OUT_EN)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_en     (banks.wr_en),
    .wr_row    (banks.wr_row),
    .wr_pair   (banks.wr_pair),
    .wr_set    (banks.wr_set),
    .k         (banks.k),
    .bank_start(banks.bank_start),
    .crc_re    (crc_rd.re),
    .crc_set   (crc_rd.set),
    .crc_word  (crc_rd.word),
    .out_re    (out_rd.re),
    .out_set   (out_rd.set),
    .out_word  (out_rd.word),
    .soft_start(soft_rd.start),
    .soft_set  (soft_rd.set),
    .soft_busy (soft_rd.busy),
    .soft_valid(soft_rd.valid),
    .soft_ready(soft_rd.ready),
    .soft_data (soft_rd.data),
    .soft_last (soft_rd.last)
);
