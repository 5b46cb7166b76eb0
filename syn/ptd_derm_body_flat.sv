// =============================================================================
// ptd_derm_body_flat.sv : ptd_derm without its large sub-units, for layout
// =============================================================================

// The sub-units of the other pieces are cut out in synthesis (PTD_CUT in
// config.mk), and their connections become ports of this piece.
module ptd_derm_body_flat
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
    output logic harq_rd_req_valid,
    output addr_t harq_rd_req_addr,
    output dma_len_t harq_rd_req_len,
    input logic harq_rd_req_ready,
    input logic harq_rd_data_valid,
    input beat_t harq_rd_data,
    input logic [BEAT_OFS_W:0] harq_rd_data_bytes,
    input logic harq_rd_data_last,
    input logic harq_rd_data_err,
    input logic [1:0] harq_rd_data_resp,
    output logic harq_rd_data_ready,
    output logic harq_wr_req_valid,
    output addr_t harq_wr_req_addr,
    output dma_len_t harq_wr_req_len,
    input logic harq_wr_req_ready,
    output logic harq_wr_data_valid,
    output beat_t harq_wr_data,
    output logic harq_wr_data_last,
    input logic harq_wr_data_ready,
    input logic harq_wr_rsp_valid,
    input logic harq_wr_rsp_err,
    input logic [1:0] harq_wr_rsp_resp,
    output logic harq_wr_rsp_ready,
    output logic llr_we,
    output logic llr_half,
    output logic llr_copy,
    output logic [CH_BANK_W-1:0] llr_bank,
    output logic [CH_ROW_W-1:0] llr_row,
    output logic [CH_DATA_W-1:0] llr_data,
    output logic llr_re,
    output logic llr_rhalf,
    output logic [CH_BANK_W-1:0] llr_rbank,
    output logic [CH_ROW_W-1:0] llr_rrow,
    input logic [CH_DATA_W-1:0] llr_rdata,
    output logic llr_tail_we,
    output logic [TAIL_LLRS-1:0][LLR_IN_W-1:0] llr_tail,
    input logic [1:0] llr_free,
    output logic llr_loaded,
    output logic wb_note,
    output logic wb_note_err,
    output logic [1:0] wb_note_resp
);

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_dma_rd_if in_rd ();
  ptd_dma_rd_if harq_rd ();
  ptd_dma_wr_if harq_wr ();
  ptd_llr_wr_if llr ();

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

  assign harq_rd_req_valid = harq_rd.req_valid;
  assign harq_rd_req_addr = harq_rd.req_addr;
  assign harq_rd_req_len = harq_rd.req_len;
  assign harq_rd.req_ready = harq_rd_req_ready;
  assign harq_rd.data_valid = harq_rd_data_valid;
  assign harq_rd.data = harq_rd_data;
  assign harq_rd.data_bytes = harq_rd_data_bytes;
  assign harq_rd.data_last = harq_rd_data_last;
  assign harq_rd.data_err = harq_rd_data_err;
  assign harq_rd.data_resp = harq_rd_data_resp;
  assign harq_rd_data_ready = harq_rd.data_ready;

  assign harq_wr_req_valid = harq_wr.req_valid;
  assign harq_wr_req_addr = harq_wr.req_addr;
  assign harq_wr_req_len = harq_wr.req_len;
  assign harq_wr.req_ready = harq_wr_req_ready;
  assign harq_wr_data_valid = harq_wr.data_valid;
  assign harq_wr_data = harq_wr.data;
  assign harq_wr_data_last = harq_wr.data_last;
  assign harq_wr.data_ready = harq_wr_data_ready;
  assign harq_wr.rsp_valid = harq_wr_rsp_valid;
  assign harq_wr.rsp_err = harq_wr_rsp_err;
  assign harq_wr.rsp_resp = harq_wr_rsp_resp;
  assign harq_wr_rsp_ready = harq_wr.rsp_ready;

  assign llr_we = llr.we;
  assign llr_half = llr.half;
  assign llr_copy = llr.copy;
  assign llr_bank = llr.bank;
  assign llr_row = llr.row;
  assign llr_data = llr.data;
  assign llr_re = llr.re;
  assign llr_rhalf = llr.rhalf;
  assign llr_rbank = llr.rbank;
  assign llr_rrow = llr.rrow;
  assign llr.rdata = llr_rdata;
  assign llr_tail_we = llr.tail_we;
  assign llr_tail = llr.tail;
  assign llr.free = llr_free;
  assign llr_loaded = llr.loaded;

  ptd_derm u_derm (
      .clk(clk),
      .rst_n(rst_n),
      .job_in(job_in.dst),
      .job_out(job_out.src),
      .in_rd(in_rd.client),
      .harq_rd(harq_rd.client),
      .harq_wr(harq_wr.client),
      .llr(llr.load),
      .wb_note(wb_note),
      .wb_note_err(wb_note_err),
      .wb_note_resp(wb_note_resp)
  );

endmodule
