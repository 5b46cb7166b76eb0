// =============================================================================
// ptd_job_queue_flat.sv : flat-port wrapper of ptd_job_queue for layout
// =============================================================================

module ptd_job_queue_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input addr_t [2-1:0] regs_ring_base,
    input logic [2-1:0][RING_LOG2_W-1:0] regs_ring_size,
    input logic [2-1:0] regs_ring_enable,
    input ring_idx_t [2-1:0] regs_ring_prod,
    input logic [2-1:0] regs_ring_reset,
    input addr_t regs_cpl_base,
    input logic [RING_LOG2_W-1:0] regs_cpl_size,
    input ring_idx_t regs_cpl_cons,
    input logic regs_cpl_cons_write,
    input logic regs_cpl_reset,
    input logic [IRQ_CAUSES-1:0] regs_irq_mask,
    input logic [IRQ_CAUSES-2:0] regs_irq_clear,
    input logic [COAL_COUNT_W-1:0] regs_coal_count,
    input logic [COAL_TIMEOUT_W-1:0] regs_coal_timeout,
    input logic regs_cpl_err_clear,
    output ring_idx_t [2-1:0] regs_ring_cons,
    output ring_idx_t regs_cpl_prod,
    output logic [IRQ_CAUSES-1:0] regs_irq_status,
    output logic regs_cpl_err_valid,
    output logic [1:0] regs_cpl_err_resp,
    output ring_idx_t regs_cpl_err_index,
    output logic regs_busy,
    output logic [2-1:0] regs_ring_active,
    output logic desc_rd_req_valid,
    output addr_t desc_rd_req_addr,
    output dma_len_t desc_rd_req_len,
    input logic desc_rd_req_ready,
    input logic desc_rd_data_valid,
    input beat_t desc_rd_data,
    input logic [BEAT_OFS_W:0] desc_rd_data_bytes,
    input logic desc_rd_data_last,
    input logic desc_rd_data_err,
    input logic [1:0] desc_rd_data_resp,
    output logic desc_rd_data_ready,
    output logic cpl_wr_req_valid,
    output addr_t cpl_wr_req_addr,
    output dma_len_t cpl_wr_req_len,
    input logic cpl_wr_req_ready,
    output logic cpl_wr_data_valid,
    output beat_t cpl_wr_data,
    output logic cpl_wr_data_last,
    input logic cpl_wr_data_ready,
    input logic cpl_wr_rsp_valid,
    input logic cpl_wr_rsp_err,
    input logic [1:0] cpl_wr_rsp_resp,
    output logic cpl_wr_rsp_ready,
    output logic dec_job_valid,
    output job_t dec_job_job,
    input logic dec_job_ready,
    input logic dec_done_valid,
    input job_t dec_done_job,
    output logic dec_done_ready,
    output logic enc_job_valid,
    output job_t enc_job_job,
    input logic enc_job_ready,
    input logic enc_done_valid,
    input job_t enc_done_job,
    output logic enc_done_ready,
    output logic irq
);

  ptd_csr_if regs ();
  ptd_dma_rd_if desc_rd ();
  ptd_dma_wr_if cpl_wr ();
  ptd_job_if dec_job ();
  ptd_job_if dec_done ();
  ptd_job_if enc_job ();
  ptd_job_if enc_done ();

  assign regs.ring_base = regs_ring_base;
  assign regs.ring_size = regs_ring_size;
  assign regs.ring_enable = regs_ring_enable;
  assign regs.ring_prod = regs_ring_prod;
  assign regs.ring_reset = regs_ring_reset;
  assign regs.cpl_base = regs_cpl_base;
  assign regs.cpl_size = regs_cpl_size;
  assign regs.cpl_cons = regs_cpl_cons;
  assign regs.cpl_cons_write = regs_cpl_cons_write;
  assign regs.cpl_reset = regs_cpl_reset;
  assign regs.irq_mask = regs_irq_mask;
  assign regs.irq_clear = regs_irq_clear;
  assign regs.coal_count = regs_coal_count;
  assign regs.coal_timeout = regs_coal_timeout;
  assign regs.cpl_err_clear = regs_cpl_err_clear;
  assign regs_ring_cons = regs.ring_cons;
  assign regs_cpl_prod = regs.cpl_prod;
  assign regs_irq_status = regs.irq_status;
  assign regs_cpl_err_valid = regs.cpl_err_valid;
  assign regs_cpl_err_resp = regs.cpl_err_resp;
  assign regs_cpl_err_index = regs.cpl_err_index;
  assign regs_busy = regs.busy;
  assign regs_ring_active = regs.ring_active;

  assign desc_rd_req_valid = desc_rd.req_valid;
  assign desc_rd_req_addr = desc_rd.req_addr;
  assign desc_rd_req_len = desc_rd.req_len;
  assign desc_rd.req_ready = desc_rd_req_ready;
  assign desc_rd.data_valid = desc_rd_data_valid;
  assign desc_rd.data = desc_rd_data;
  assign desc_rd.data_bytes = desc_rd_data_bytes;
  assign desc_rd.data_last = desc_rd_data_last;
  assign desc_rd.data_err = desc_rd_data_err;
  assign desc_rd.data_resp = desc_rd_data_resp;
  assign desc_rd_data_ready = desc_rd.data_ready;

  assign cpl_wr_req_valid = cpl_wr.req_valid;
  assign cpl_wr_req_addr = cpl_wr.req_addr;
  assign cpl_wr_req_len = cpl_wr.req_len;
  assign cpl_wr.req_ready = cpl_wr_req_ready;
  assign cpl_wr_data_valid = cpl_wr.data_valid;
  assign cpl_wr_data = cpl_wr.data;
  assign cpl_wr_data_last = cpl_wr.data_last;
  assign cpl_wr.data_ready = cpl_wr_data_ready;
  assign cpl_wr.rsp_valid = cpl_wr_rsp_valid;
  assign cpl_wr.rsp_err = cpl_wr_rsp_err;
  assign cpl_wr.rsp_resp = cpl_wr_rsp_resp;
  assign cpl_wr_rsp_ready = cpl_wr.rsp_ready;

  assign dec_job_valid = dec_job.valid;
  assign dec_job_job = dec_job.job;
  assign dec_job.ready = dec_job_ready;

  assign dec_done.valid = dec_done_valid;
  assign dec_done.job = dec_done_job;
  assign dec_done_ready = dec_done.ready;

  assign enc_job_valid = enc_job.valid;
  assign enc_job_job = enc_job.job;
  assign enc_job.ready = enc_job_ready;

  assign enc_done.valid = enc_done_valid;
  assign enc_done.job = enc_done_job;
  assign enc_done_ready = enc_done.ready;

  ptd_job_queue u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs.jq),
      .desc_rd(desc_rd.client),
      .cpl_wr(cpl_wr.client),
      .dec_job(dec_job.src),
      .dec_done(dec_done.dst),
      .enc_job(enc_job.src),
      .enc_done(enc_done.dst),
      .irq(irq)
  );

endmodule
