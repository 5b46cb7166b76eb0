// =============================================================================
// ptd_agu_body_flat.sv : ptd_agu without its table RAM, for layout
// =============================================================================

module ptd_agu_body_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_in_valid,
    input job_t job_in_job,
    output logic job_in_ready,
    output logic job_out_valid,
    output job_t job_out_job,
    input logic job_out_ready,
    input logic loaded_valid,
    input job_t loaded_job,
    input logic loaded_ready,
    input logic wb_note,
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
    input logic half_job_switch,
    input logic half_job_drop,
    input logic half_half_start,
    input logic [HALF_W-1:0] half_half_index,
    input logic half_constituent,
    input logic half_hd_set,
    output logic half_agu_ready,
    output logic addr_valid,
    output logic [LANES-1:0] addr_lane_en,
    output logic [LANES-1:0][K_W-1:0] addr_addr,
    output logic addr_last,
    output k_t addr_geom_k,
    output logic addr_geom_table,
    output logic [EXT_BANKS-1:0][K_W-2:0] addr_geom_bank_start,
    input logic addr_ready
);

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_job_if job_loaded ();
  ptd_dma_rd_if table_rd ();
  ptd_half_if half ();
  ptd_addr_if addr ();

  assign job_in.valid = job_in_valid;
  assign job_in.job = job_in_job;
  assign job_in_ready = job_in.ready;

  assign job_out_valid = job_out.valid;
  assign job_out_job = job_out.job;
  assign job_out.ready = job_out_ready;

  assign job_loaded.valid = loaded_valid;
  assign job_loaded.ready = loaded_ready;
  assign job_loaded.job = loaded_job;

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

  assign half.job_switch = half_job_switch;
  assign half.job_drop = half_job_drop;
  assign half.half_start = half_half_start;
  assign half.half_index = half_half_index;
  assign half.constituent = half_constituent;
  assign half.hd_set = half_hd_set;
  assign half_agu_ready = half.agu_ready;

  assign addr_valid = addr.valid;
  assign addr_lane_en = addr.lane_en;
  assign addr_addr = addr.addr;
  assign addr_last = addr.last;
  assign addr_geom_k = addr.geom_k;
  assign addr_geom_table = addr.geom_table;
  assign addr_geom_bank_start = addr.geom_bank_start;
  assign addr.ready = addr_ready;

  ptd_agu u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .job_in(job_in.dst),
      .job_out(job_out.src),
      .loaded(job_loaded.mon),
      .table_rd(table_rd.client),
      .half(half.agu),
      .addr(addr.src),
      .wb_note(wb_note)
  );

endmodule
