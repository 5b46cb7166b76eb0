// =============================================================================
// ptd_agu_table_flat.sv : flat-port wrapper of ptd_agu_table for layout
// =============================================================================

module ptd_agu_table_flat
  import ptd_pkg::*;
#(
    parameter int unsigned PAIR_W = K_W - 1
) (
    input logic clk,
    input logic rst_n,
    output logic table_rd_req_valid,
    output addr_t table_rd_req_addr,
    output dma_len_t table_rd_req_len,
    input logic table_rd_req_ready,
    input logic table_rd_data_valid,
    input beat_t table_rd_data,
    input logic [BEAT_OFS_W:0] table_rd_data_bytes,
    input logic table_rd_data_last,
    input logic table_rd_data_err,
    input logic [1:0] table_rd_data_resp,
    output logic table_rd_data_ready,
    input logic load_start,
    input addr_t load_addr,
    input k_t load_k,
    input logic load_slot,
    input logic [ENGINES-1:0][PAIR_W-1:0] load_win_start,
    input logic [ENGINES-1:0][EXT_ROW_W-1:0] load_win_row,
    output logic load_done,
    output status_e load_status,
    output logic [7:0] load_detail,
    input logic read_en,
    input logic [PAIR_W-1:0] read_beat,
    input logic read_slot,
    input logic [ENGINES-1:0] read_win_en,
    input logic [ENGINES-1:0][EXT_ROW_W-1:0] read_win_row,
    output logic [LANES-1:0][K_W-1:0] read_addr
);

  ptd_dma_rd_if table_rd ();

  assign table_rd_req_valid = table_rd.req_valid;
  assign table_rd_req_addr = table_rd.req_addr;
  assign table_rd_req_len = table_rd.req_len;
  assign table_rd.req_ready = table_rd_req_ready;
  assign table_rd.data_valid = table_rd_data_valid;
  assign table_rd.data = table_rd_data;
  assign table_rd.data_bytes = table_rd_data_bytes;
  assign table_rd.data_last = table_rd_data_last;
  assign table_rd.data_err = table_rd_data_err;
  assign table_rd.data_resp = table_rd_data_resp;
  assign table_rd_data_ready = table_rd.data_ready;

  ptd_agu_table #(
      .PAIR_W(PAIR_W)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .table_rd(table_rd.client),
      .load_start(load_start),
      .load_addr(load_addr),
      .load_k(load_k),
      .load_slot(load_slot),
      .load_win_start(load_win_start),
      .load_win_row(load_win_row),
      .load_done(load_done),
      .load_status(load_status),
      .load_detail(load_detail),
      .read_en(read_en),
      .read_beat(read_beat),
      .read_slot(read_slot),
      .read_win_en(read_win_en),
      .read_win_row(read_win_row),
      .read_addr(read_addr)
  );

endmodule
