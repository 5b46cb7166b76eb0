// =============================================================================
// ptd_output_flat.sv : flat-port wrapper of ptd_output for layout
// =============================================================================

module ptd_output_flat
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
    output logic hd_rd_re,
    output logic hd_rd_set,
    output logic [$clog2(K_MAX/64)-1:0] hd_rd_word,
    input logic [64-1:0] hd_rd_data,
    output logic soft_rd_start,
    output logic soft_rd_set,
    input logic soft_rd_busy,
    input logic soft_rd_valid,
    input beat_t soft_rd_data,
    input logic soft_rd_last,
    output logic soft_rd_ready,
    output logic hard_wr_req_valid,
    output addr_t hard_wr_req_addr,
    output dma_len_t hard_wr_req_len,
    input logic hard_wr_req_ready,
    output logic hard_wr_data_valid,
    output beat_t hard_wr_data,
    output logic hard_wr_data_last,
    input logic hard_wr_data_ready,
    input logic hard_wr_rsp_valid,
    input logic hard_wr_rsp_err,
    input logic [1:0] hard_wr_rsp_resp,
    output logic hard_wr_rsp_ready,
    output logic soft_wr_req_valid,
    output addr_t soft_wr_req_addr,
    output dma_len_t soft_wr_req_len,
    input logic soft_wr_req_ready,
    output logic soft_wr_data_valid,
    output beat_t soft_wr_data,
    output logic soft_wr_data_last,
    input logic soft_wr_data_ready,
    input logic soft_wr_rsp_valid,
    input logic soft_wr_rsp_err,
    input logic [1:0] soft_wr_rsp_resp,
    output logic soft_wr_rsp_ready,
    output logic set_release,
    output logic set_release_set
);

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_hd_rd_if hd_rd ();
  ptd_soft_rd_if soft_rd ();
  ptd_dma_wr_if hard_wr ();
  ptd_dma_wr_if soft_wr ();

  assign job_in.valid = job_in_valid;
  assign job_in.job = job_in_job;
  assign job_in_ready = job_in.ready;

  assign job_out_valid = job_out.valid;
  assign job_out_job = job_out.job;
  assign job_out.ready = job_out_ready;

  assign hd_rd_re = hd_rd.re;
  assign hd_rd_set = hd_rd.set;
  assign hd_rd_word = hd_rd.word;
  assign hd_rd.data = hd_rd_data;

  assign soft_rd_start = soft_rd.start;
  assign soft_rd_set = soft_rd.set;
  assign soft_rd.busy = soft_rd_busy;
  assign soft_rd.valid = soft_rd_valid;
  assign soft_rd.data = soft_rd_data;
  assign soft_rd.last = soft_rd_last;
  assign soft_rd_ready = soft_rd.ready;

  assign hard_wr_req_valid = hard_wr.req_valid;
  assign hard_wr_req_addr = hard_wr.req_addr;
  assign hard_wr_req_len = hard_wr.req_len;
  assign hard_wr.req_ready = hard_wr_req_ready;
  assign hard_wr_data_valid = hard_wr.data_valid;
  assign hard_wr_data = hard_wr.data;
  assign hard_wr_data_last = hard_wr.data_last;
  assign hard_wr.data_ready = hard_wr_data_ready;
  assign hard_wr.rsp_valid = hard_wr_rsp_valid;
  assign hard_wr.rsp_err = hard_wr_rsp_err;
  assign hard_wr.rsp_resp = hard_wr_rsp_resp;
  assign hard_wr_rsp_ready = hard_wr.rsp_ready;

  assign soft_wr_req_valid = soft_wr.req_valid;
  assign soft_wr_req_addr = soft_wr.req_addr;
  assign soft_wr_req_len = soft_wr.req_len;
  assign soft_wr.req_ready = soft_wr_req_ready;
  assign soft_wr_data_valid = soft_wr.data_valid;
  assign soft_wr_data = soft_wr.data;
  assign soft_wr_data_last = soft_wr.data_last;
  assign soft_wr.data_ready = soft_wr_data_ready;
  assign soft_wr.rsp_valid = soft_wr_rsp_valid;
  assign soft_wr.rsp_err = soft_wr_rsp_err;
  assign soft_wr.rsp_resp = soft_wr_rsp_resp;
  assign soft_wr_rsp_ready = soft_wr.rsp_ready;

  ptd_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .job_in(job_in.dst),
      .job_out(job_out.src),
      .hd_rd(hd_rd.reader),
      .soft_rd(soft_rd.reader),
      .hard_wr(hard_wr.client),
      .soft_wr(soft_wr.client),
      .set_release(set_release),
      .set_release_set(set_release_set)
  );

endmodule
