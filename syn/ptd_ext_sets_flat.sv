// =============================================================================
// ptd_ext_sets_flat.sv : flat-port wrapper of ptd_ext_sets for layout
// =============================================================================

module ptd_ext_sets_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [EXT_SUBBANKS-1:0] banks_wr_en,
    input logic [EXT_SUBBANKS-1:0][K_W-1-1:0] banks_wr_pair,
    input logic [EXT_SUBBANKS-1:0] banks_wr_hd,
    input logic [EXT_SUBBANKS-1:0][SOFT_W-1:0] banks_wr_soft,
    input logic banks_wr_set,
    output logic banks_wr_busy,
    input k_t banks_k,
    input logic [EXT_BANKS-1:0][K_W-1-1:0] banks_bank_start,
    input logic crc_rd_re,
    input logic crc_rd_set,
    input logic [$clog2(K_MAX/64)-1:0] crc_rd_word,
    output logic [64-1:0] crc_rd_data,
    input logic out_rd_re,
    input logic out_rd_set,
    input logic [$clog2(K_MAX/64)-1:0] out_rd_word,
    output logic [64-1:0] out_rd_data,
    input logic soft_rd_start,
    input logic soft_rd_set,
    output logic soft_rd_busy,
    output logic soft_rd_valid,
    output beat_t soft_rd_data,
    output logic soft_rd_last,
    input logic soft_rd_ready
);

  ptd_bank_if banks ();
  ptd_hd_rd_if crc_rd ();
  ptd_hd_rd_if out_rd ();
  ptd_soft_rd_if soft_rd ();

  // The sets take only the decision bit of each written entry, so the piece
  // has no pins for the other fields
  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      banks.wr_entry[s]    = '0;
      banks.wr_entry[s].hd = banks_wr_hd[s];
    end
  end

  assign banks.wr_en = banks_wr_en;
  assign banks.wr_pair = banks_wr_pair;
  assign banks.wr_soft = banks_wr_soft;
  assign banks.wr_set = banks_wr_set;
  assign banks_wr_busy = banks.wr_busy;
  assign banks.k = banks_k;
  assign banks.bank_start = banks_bank_start;

  assign crc_rd.re = crc_rd_re;
  assign crc_rd.set = crc_rd_set;
  assign crc_rd.word = crc_rd_word;
  assign crc_rd_data = crc_rd.data;

  assign out_rd.re = out_rd_re;
  assign out_rd.set = out_rd_set;
  assign out_rd.word = out_rd_word;
  assign out_rd_data = out_rd.data;

  assign soft_rd.start = soft_rd_start;
  assign soft_rd.set = soft_rd_set;
  assign soft_rd_busy = soft_rd.busy;
  assign soft_rd_valid = soft_rd.valid;
  assign soft_rd_data = soft_rd.data;
  assign soft_rd_last = soft_rd.last;
  assign soft_rd.ready = soft_rd_ready;

  ptd_ext_sets u_ext_sets (
      .clk(clk),
      .rst_n(rst_n),
      .banks(banks.sets),
      .crc_rd(crc_rd.store),
      .out_rd(out_rd.store),
      .soft_rd(soft_rd.store)
  );

endmodule
