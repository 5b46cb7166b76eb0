// =============================================================================
// ptd_perm_net_flat.sv : flat-port wrapper of ptd_perm_net for layout
// =============================================================================

module ptd_perm_net_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic half_job_switch,
    input logic half_half_start,
    input logic [HALF_W-1:0] half_half_index,
    input logic half_constituent,
    input logic half_hd_set,
    input logic addr_valid,
    input logic [LANES-1:0] addr_lane_en,
    input logic [LANES-1:0][K_W-1:0] addr_addr,
    input logic addr_last,
    input k_t addr_geom_k,
    input logic addr_geom_table,
    input logic [EXT_BANKS-1:0][K_W-2:0] addr_geom_bank_start,
    output logic addr_ready,
    output logic ext_rd_valid,
    output logic [LANES-1:0][K_W-1:0] ext_rd_addr,
    output ext_entry_t [LANES-1:0] ext_rd_entry,
    input logic ext_rd_ready,
    input logic [LANES-1:0] ext_wr_valid,
    input logic [LANES-1:0][K_W-1:0] ext_wr_addr,
    input ext_entry_t [LANES-1:0] ext_wr_entry,
    input logic [LANES-1:0][SOFT_W-1:0] ext_wr_soft_llr,
    output logic ext_wr_ready,
    output logic ext_wr_idle,
    output logic [EXT_SUBBANKS-1:0] banks_rd_en,
    output logic [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] banks_rd_row,
    input ext_entry_t [EXT_SUBBANKS-1:0] banks_rd_entry,
    output logic [EXT_SUBBANKS-1:0] banks_wr_en,
    output logic [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] banks_wr_row,
    output logic [EXT_SUBBANKS-1:0][K_W-1-1:0] banks_wr_pair,
    output ext_entry_t [EXT_SUBBANKS-1:0] banks_wr_entry,
    output logic [EXT_SUBBANKS-1:0][SOFT_W-1:0] banks_wr_soft,
    output logic banks_wr_set,
    input logic banks_wr_busy,
    output k_t banks_k,
    output logic [EXT_BANKS-1:0][K_W-1-1:0] banks_bank_start
);

  ptd_half_if half ();
  ptd_addr_if addr ();
  ptd_ext_rd_if ext_rd ();
  ptd_ext_wr_if ext_wr ();
  ptd_bank_if banks ();

  assign half.job_switch = half_job_switch;
  assign half.half_start = half_half_start;
  assign half.half_index = half_half_index;
  assign half.constituent = half_constituent;
  assign half.hd_set = half_hd_set;

  assign addr.valid = addr_valid;
  assign addr.lane_en = addr_lane_en;
  assign addr.addr = addr_addr;
  assign addr.last = addr_last;
  assign addr.geom_k = addr_geom_k;
  assign addr.geom_table = addr_geom_table;
  assign addr.geom_bank_start = addr_geom_bank_start;
  assign addr_ready = addr.ready;

  assign ext_rd_valid = ext_rd.valid;
  assign ext_rd_addr = ext_rd.addr;
  assign ext_rd_entry = ext_rd.entry;
  assign ext_rd.ready = ext_rd_ready;

  assign ext_wr.valid = ext_wr_valid;
  assign ext_wr.addr = ext_wr_addr;
  assign ext_wr.entry = ext_wr_entry;
  assign ext_wr.soft_llr = ext_wr_soft_llr;
  assign ext_wr_ready = ext_wr.ready;
  assign ext_wr_idle = ext_wr.idle;

  assign banks_rd_en = banks.rd_en;
  assign banks_rd_row = banks.rd_row;
  assign banks.rd_entry = banks_rd_entry;
  assign banks_wr_en = banks.wr_en;
  assign banks_wr_row = banks.wr_row;
  assign banks_wr_pair = banks.wr_pair;
  assign banks_wr_entry = banks.wr_entry;
  assign banks_wr_soft = banks.wr_soft;
  assign banks_wr_set = banks.wr_set;
  assign banks.wr_busy = banks_wr_busy;
  assign banks_k = banks.k;
  assign banks_bank_start = banks.bank_start;

  ptd_perm_net u_perm_net (
      .clk(clk),
      .rst_n(rst_n),
      .half(half.unit),
      .addr(addr.dst),
      .ext_rd(ext_rd.src),
      .ext_wr(ext_wr.dst),
      .banks(banks.perm)
  );

endmodule
