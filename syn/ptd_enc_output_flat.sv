// =============================================================================
// ptd_enc_output_flat.sv : encoder circular buffer, rate match and write
// =============================================================================

module ptd_enc_output_flat
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Circular buffer groups
    input  logic                        cb_valid,
    input  logic                        cb_first,
    input  logic                        cb_last,
    input  logic                        cb_half,
    input  logic      [  ENC_LANES-1:0] cb_sys_bits,
    input  logic      [2*ENC_LANES-1:0] cb_par_bits,
    input  logic      [  TAIL_BITS-1:0] cb_tail_sys,
    input  logic      [  TAIL_BITS-1:0] cb_tail_par,
    input  logic      [            1:0] cb_memory,
    input  sys_addr_t                   cb_sys_base,
    input  par_addr_t                   cb_par_base,
    input  logic      [   CB_OFS_W-1:0] cb_boundary_ofs,
    output logic                        sys_close,
    output logic                        par_close,

    // Rate match parameters and job
    input  logic            setup_start,
    input  logic            setup_set,
    input  enc_job_t        setup_job,
    input  logic            setup_free,
    input  logic            setup_free_set,
    output logic            setup_busy,
    output logic      [1:0] setup_ready,
    input  logic            rate_start,
    input  logic            rate_set,
    input  sys_addr_t       rate_sys_base,
    input  par_addr_t       rate_par_base,
    input  enc_job_t        rate_job,
    output logic            rate_stop,

    // Write job and completions
    input  logic      write_start,
    input  enc_job_t  write_job,
    output logic      write_idle,
    output logic      write_leave,
    output logic      complete,
    output enc_done_t complete_job,
    input  logic      complete_ready,

    // Output write client
    output logic           out_wr_req_valid,
    output addr_t          out_wr_req_addr,
    output dma_len_t       out_wr_req_len,
    input  logic           out_wr_req_ready,
    output logic           out_wr_data_valid,
    output beat_t          out_wr_data,
    output logic           out_wr_data_last,
    input  logic           out_wr_data_ready,
    input  logic           out_wr_rsp_valid,
    input  logic           out_wr_rsp_err,
    input  logic     [1:0] out_wr_rsp_resp,
    output logic           out_wr_rsp_ready
);

  // Circular buffer reads
  logic      sys_re;
  sys_addr_t sys_raddr;
  cb_word_t  sys_rdata;
  logic      par_re;
  par_addr_t par_raddr;
  cb_word_t  par_rdata;

  // Output beats
  logic      beat_room;
  logic      beat_push;
  beat_t     beat_data;
  logic      beat_last;

  ptd_enc_cbuf u_cbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (cb_valid),
      .in_first       (cb_first),
      .in_last        (cb_last),
      .in_half        (cb_half),
      .in_sys_bits    (cb_sys_bits),
      .in_par_bits    (cb_par_bits),
      .in_tail_sys    (cb_tail_sys),
      .in_tail_par    (cb_tail_par),
      .in_memory      (cb_memory),
      .in_sys_base    (cb_sys_base),
      .in_par_base    (cb_par_base),
      .in_boundary_ofs(cb_boundary_ofs),
      .sys_close      (sys_close),
      .par_close      (par_close),
      .sys_re         (sys_re),
      .sys_raddr      (sys_raddr),
      .sys_rdata      (sys_rdata),
      .par_re         (par_re),
      .par_raddr      (par_raddr),
      .par_rdata      (par_rdata)
  );

  ptd_rate_match u_rate_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .setup_start   (setup_start),
      .setup_set     (setup_set),
      .setup_job     (setup_job),
      .setup_free    (setup_free),
      .setup_free_set(setup_free_set),
      .setup_busy    (setup_busy),
      .setup_ready   (setup_ready),
      .start         (rate_start),
      .set           (rate_set),
      .sys_base      (rate_sys_base),
      .par_base      (rate_par_base),
      .job           (rate_job),
      .stop          (rate_stop),
      .sys_re        (sys_re),
      .sys_raddr     (sys_raddr),
      .sys_rdata     (sys_rdata),
      .par_re        (par_re),
      .par_raddr     (par_raddr),
      .par_rdata     (par_rdata),
      .room          (beat_room),
      .push          (beat_push),
      .push_data     (beat_data),
      .push_last     (beat_last)
  );

  ptd_enc_write u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (beat_push),
      .push_data     (beat_data),
      .push_last     (beat_last),
      .room          (beat_room),
      .start         (write_start),
      .job           (write_job),
      .idle          (write_idle),
      .leave         (write_leave),
      .complete      (complete),
      .complete_job  (complete_job),
      .complete_ready(complete_ready),
      .req_valid     (out_wr_req_valid),
      .req_ready     (out_wr_req_ready),
      .req_addr      (out_wr_req_addr),
      .req_len       (out_wr_req_len),
      .data_valid    (out_wr_data_valid),
      .data_ready    (out_wr_data_ready),
      .data          (out_wr_data),
      .data_last     (out_wr_data_last),
      .wr_rsp_valid  (out_wr_rsp_valid),
      .wr_rsp_ready  (out_wr_rsp_ready),
      .wr_rsp_err    (out_wr_rsp_err),
      .wr_rsp_resp   (out_wr_rsp_resp)
  );

endmodule
