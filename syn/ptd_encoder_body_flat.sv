// =============================================================================
// ptd_encoder_body_flat.sv : ptd_encoder without its large stages, for layout
// =============================================================================

// The sub-units of the other pieces are cut out in synthesis (PTD_CUT in
// config.mk), and their connections become ports of this piece.
module ptd_encoder_body_flat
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
    output logic in_rd_req_valid,
    output addr_t in_rd_req_addr,
    output dma_len_t in_rd_req_len,
    input logic in_rd_req_ready,
    input logic in_rd_data_valid,
    input beat_t in_rd_data,
    input logic [BEAT_OFS_W:0] in_rd_data_bytes,
    input logic in_rd_data_last,
    input logic in_rd_data_err,
    input logic [1:0] in_rd_data_resp,
    output logic in_rd_data_ready,
    output logic out_wr_req_valid,
    output addr_t out_wr_req_addr,
    output dma_len_t out_wr_req_len,
    input logic out_wr_req_ready,
    output logic out_wr_data_valid,
    output beat_t out_wr_data,
    output logic out_wr_data_last,
    input logic out_wr_data_ready,
    input logic out_wr_rsp_valid,
    input logic out_wr_rsp_err,
    input logic [1:0] out_wr_rsp_resp,
    output logic out_wr_rsp_ready
);

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_dma_rd_if in_rd ();
  ptd_dma_wr_if out_wr ();

  assign job_in.valid = job_in_valid;
  assign job_in.job = job_in_job;
  assign job_in_ready = job_in.ready;

  assign job_out_valid = job_out.valid;
  assign job_out_job = job_out.job;
  assign job_out.ready = job_out_ready;

  assign in_rd_req_valid = in_rd.req_valid;
  assign in_rd_req_addr = in_rd.req_addr;
  assign in_rd_req_len = in_rd.req_len;
  assign in_rd.req_ready = in_rd_req_ready;
  assign in_rd.data_valid = in_rd_data_valid;
  assign in_rd.data = in_rd_data;
  assign in_rd.data_bytes = in_rd_data_bytes;
  assign in_rd.data_last = in_rd_data_last;
  assign in_rd.data_err = in_rd_data_err;
  assign in_rd.data_resp = in_rd_data_resp;
  assign in_rd_data_ready = in_rd.data_ready;

  assign out_wr_req_valid = out_wr.req_valid;
  assign out_wr_req_addr = out_wr.req_addr;
  assign out_wr_req_len = out_wr.req_len;
  assign out_wr.req_ready = out_wr_req_ready;
  assign out_wr_data_valid = out_wr.data_valid;
  assign out_wr_data = out_wr.data;
  assign out_wr_data_last = out_wr.data_last;
  assign out_wr.data_ready = out_wr_data_ready;
  assign out_wr.rsp_valid = out_wr_rsp_valid;
  assign out_wr.rsp_err = out_wr_rsp_err;
  assign out_wr.rsp_resp = out_wr_rsp_resp;
  assign out_wr_rsp_ready = out_wr.rsp_ready;

  ptd_encoder u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .job_in(job_in.dst),
      .job_out(job_out.src),
      .in_rd(in_rd.client),
      .out_wr(out_wr.client)
  );

endmodule
