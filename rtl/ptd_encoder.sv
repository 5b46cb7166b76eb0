// =============================================================================
// ptd_encoder.sv : pipelined turbo encoder and rate matcher
// =============================================================================

// Jobs wait in a ring of tokens in arrival order. Four stages (load, encode,
// rate match, write) each work on their own job and pass it on by moving
// their pointer, so up to four jobs are in progress at once. A job whose
// status is not OK is passed through every stage without work.
module ptd_encoder
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptd_job_if.dst job_in,
    ptd_job_if.src job_out,

    ptd_dma_rd_if.client in_rd,
    ptd_dma_wr_if.client out_wr
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned PTR_W = SLOT_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  // ===========================================================================
  // Token ring
  // ===========================================================================
  enc_job_t [SLOTS-1:0] slot;
  ptr_t                 tail;
  ptr_t                 load_ptr;
  ptr_t                 code_ptr;
  ptr_t                 rate_ptr;
  ptr_t                 head;
  logic                 accept;

  enc_job_t             load_job;
  enc_job_t             code_job;
  enc_job_t             rate_job;
  enc_job_t             write_job;

  assign job_in.ready = (tail - head) != PTR_W'(SLOTS);
  assign accept       = job_in.valid && job_in.ready;

  assign load_job     = slot[load_ptr[SLOT_W-1:0]];
  assign code_job     = slot[code_ptr[SLOT_W-1:0]];
  assign rate_job     = slot[rate_ptr[SLOT_W-1:0]];
  assign write_job    = slot[head[SLOT_W-1:0]];

  // ===========================================================================
  // Stage hand-over
  // ===========================================================================
  logic       load_busy;
  logic       load_skip;
  logic       load_start;
  logic       load_done;
  logic       load_failed;
  logic [1:0] load_resp;

  logic       code_busy;
  logic       code_skip;
  logic       code_start;
  logic       code_done;
  logic       code_dma_failed;
  logic [1:0] code_resp;
  logic       code_bad;
  logic       code_failed;

  logic       rate_busy;
  logic       rate_skip;
  logic       rate_start;
  logic       rate_done;

  logic       write_idle;
  logic       write_start;
  logic       write_rsp_done;
  logic       write_rsp_err;
  logic [1:0] write_rsp_resp;
  logic       write_complete;
  logic       write_leave;

  // Buffer ownership
  logic [1:0] in_held;
  logic       in_wr_sel;
  logic       in_rd_sel;
  logic       staged;
  logic       table_wait;
  logic [1:0] cb_held;
  logic       cb_wr_sel;
  logic       cb_rd_sel;
  logic       setup_busy;
  logic [1:0] setup_ready;

  // The load stage waits after a table job until its encode stage has read
  // the table, because both use the one read client.
  assign load_skip = load_ptr != tail && !load_busy && load_job.status != ST_OK;
  assign load_start = load_ptr != tail && !load_busy && load_job.status == ST_OK
                   && !table_wait && !staged && in_held != 2'd2;

  assign code_skip = code_ptr != load_ptr && !code_busy && code_job.status != ST_OK;
  assign code_start = code_ptr != load_ptr && !code_busy && code_job.status == ST_OK
                   && cb_held != 2'd2 && !setup_busy;
  assign code_failed = code_dma_failed || code_bad;

  assign rate_skip = rate_ptr != code_ptr && !rate_busy && rate_job.status != ST_OK;
  assign rate_start = rate_ptr != code_ptr && !rate_busy && rate_job.status == ST_OK
                   && setup_ready[cb_rd_sel];

  // A write starts as soon as its job is being rate matched
  assign write_start = write_idle && (head != rate_ptr || rate_busy);
  assign write_leave = write_complete && job_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail       <= '0;
      load_ptr   <= '0;
      code_ptr   <= '0;
      rate_ptr   <= '0;
      head       <= '0;
      load_busy  <= 1'b0;
      code_busy  <= 1'b0;
      rate_busy  <= 1'b0;
      in_held    <= '0;
      in_wr_sel  <= 1'b0;
      in_rd_sel  <= 1'b0;
      staged     <= 1'b0;
      table_wait <= 1'b0;
      cb_held    <= '0;
      cb_wr_sel  <= 1'b0;
      cb_rd_sel  <= 1'b0;
    end else begin
      if (accept) tail <= tail + 1'b1;

      // load
      if (load_start) load_busy <= 1'b1;
      if (load_done) load_busy <= 1'b0;
      if (load_skip || load_done) load_ptr <= load_ptr + 1'b1;
      if (load_done && !load_failed) begin
        in_wr_sel <= !in_wr_sel;
        staged    <= 1'b1;
        if (load_job.ilv_mode == ILV_TABLE) table_wait <= 1'b1;
      end
      in_held <= in_held + 2'(load_start) - 2'(load_done && load_failed) - 2'(code_done);

      // encode
      if (code_start) begin
        code_busy <= 1'b1;
        staged    <= 1'b0;
      end
      if (code_done) begin
        code_busy <= 1'b0;
        in_rd_sel <= !in_rd_sel;
        if (code_job.ilv_mode == ILV_TABLE) table_wait <= 1'b0;
        if (!code_failed) cb_wr_sel <= !cb_wr_sel;
      end
      if (code_skip || code_done) code_ptr <= code_ptr + 1'b1;
      cb_held <= cb_held + 2'(code_start) - 2'(code_done && code_failed) - 2'(rate_done);

      // rate match
      if (rate_start) rate_busy <= 1'b1;
      if (rate_done) begin
        rate_busy <= 1'b0;
        cb_rd_sel <= !cb_rd_sel;
      end
      if (rate_skip || rate_done) rate_ptr <= rate_ptr + 1'b1;

      // write
      if (write_leave) head <= head + 1'b1;
    end
  end

  // ===========================================================================
  // Tokens and outcomes
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (accept) begin
      slot[tail[SLOT_W-1:0]] <= enc_job_of(job_in.job);
    end
    if (load_done && load_failed) begin
      slot[load_ptr[SLOT_W-1:0]].status    <= ST_DMA_ERR;
      slot[load_ptr[SLOT_W-1:0]].err_field <= dma_detail(XFER_ENC_IN, load_resp);
    end
    if (code_done && code_dma_failed) begin
      slot[code_ptr[SLOT_W-1:0]].status    <= ST_DMA_ERR;
      slot[code_ptr[SLOT_W-1:0]].err_field <= dma_detail(XFER_TABLE, code_resp);
    end else if (code_done && code_bad) begin
      slot[code_ptr[SLOT_W-1:0]].status    <= ST_BAD_TABLE;
      slot[code_ptr[SLOT_W-1:0]].err_field <= '0;
    end
    if (write_rsp_done && write_rsp_err) begin
      slot[head[SLOT_W-1:0]].status    <= ST_DMA_ERR;
      slot[head[SLOT_W-1:0]].err_field <= dma_detail(XFER_ENC_OUT, write_rsp_resp);
    end
  end

  assign job_out.valid = write_complete;
  assign job_out.job   = job_of(write_job);

  // ===========================================================================
  // Read client, shared by the input and table reads
  // ===========================================================================
  logic     load_req_valid;
  addr_t    load_req_addr;
  dma_len_t load_req_len;
  logic     load_data_ready;
  logic     tbl_req_valid;
  addr_t    tbl_req_addr;
  dma_len_t tbl_req_len;
  logic     tbl_data_ready;

  assign in_rd.req_valid  = table_wait ? tbl_req_valid : load_req_valid;
  assign in_rd.req_addr   = table_wait ? tbl_req_addr : load_req_addr;
  assign in_rd.req_len    = table_wait ? tbl_req_len : load_req_len;
  assign in_rd.data_ready = table_wait ? tbl_data_ready : load_data_ready;

  // ===========================================================================
  // Load stage
  // ===========================================================================
  logic                     inbuf_we;
  in_addr_t                 inbuf_waddr;
  beat_t                    inbuf_wdata;
  k_t       [ENC_LANES-1:0] pi_start;
  k_t       [ENC_LANES-1:0] step_start;
  k_t                       step_delta;

  ptd_enc_load u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (load_start),
      .job       (load_job),
      .buffer    (in_wr_sel),
      .done      (load_done),
      .failed    (load_failed),
      .fail_resp (load_resp),
      .req_valid (load_req_valid),
      .req_ready (in_rd.req_ready && !table_wait),
      .req_addr  (load_req_addr),
      .req_len   (load_req_len),
      .data_valid(in_rd.data_valid && !table_wait),
      .data_ready(load_data_ready),
      .data      (in_rd.data),
      .data_last (in_rd.data_last),
      .data_err  (in_rd.data_err),
      .data_resp (in_rd.data_resp),
      .buf_we    (inbuf_we),
      .buf_waddr (inbuf_waddr),
      .buf_wdata (inbuf_wdata),
      .pi_start  (pi_start),
      .step_start(step_start),
      .step_delta(step_delta)
  );

  // ===========================================================================
  // Input buffer
  // ===========================================================================
  logic                                                     nat_re;
  in_addr_t                                                 nat_raddr;
  beat_t                                                    nat_rdata;
  logic     [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_re;
  in_addr_t [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_raddr;
  logic     [IN_COPIES-1:0][IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_rdata;

  ptd_enc_inbuf u_inbuf (
      .clk       (clk),
      .we        (inbuf_we),
      .waddr     (inbuf_waddr),
      .wdata     (inbuf_wdata),
      .nat_re    (nat_re),
      .nat_raddr (nat_raddr),
      .nat_rdata (nat_rdata),
      .bank_re   (bank_re),
      .bank_raddr(bank_raddr),
      .bank_rdata(bank_rdata)
  );

  // ===========================================================================
  // Encode stage
  // ===========================================================================
  logic                   sys_valid;
  logic                   sys_half;
  logic [  ENC_LANES-1:0] sys_bits;
  logic                   par_valid;
  logic                   par_half;
  logic [2*ENC_LANES-1:0] par_bits;
  logic                   tail_valid;
  logic [  TAIL_BITS-1:0] tail_sys;
  logic [  TAIL_BITS-1:0] tail_par;
  logic                   flush_done;

  ptd_enc_core u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (code_start),
      .job           (code_job),
      .in_buffer     (in_rd_sel),
      .pi_start      (pi_start),
      .step_start    (step_start),
      .step_delta    (step_delta),
      .done          (code_done),
      .tbl_failed    (code_dma_failed),
      .tbl_resp      (code_resp),
      .tbl_bad       (code_bad),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req_ready (in_rd.req_ready && table_wait),
      .tbl_req_addr  (tbl_req_addr),
      .tbl_req_len   (tbl_req_len),
      .tbl_data_valid(in_rd.data_valid && table_wait),
      .tbl_data_ready(tbl_data_ready),
      .tbl_data      (in_rd.data),
      .tbl_data_last (in_rd.data_last),
      .tbl_data_err  (in_rd.data_err),
      .tbl_data_resp (in_rd.data_resp),
      .nat_re        (nat_re),
      .nat_raddr     (nat_raddr),
      .nat_rdata     (nat_rdata),
      .bank_re       (bank_re),
      .bank_raddr    (bank_raddr),
      .bank_rdata    (bank_rdata),
      .sys_valid     (sys_valid),
      .sys_half      (sys_half),
      .sys_bits      (sys_bits),
      .par_valid     (par_valid),
      .par_half      (par_half),
      .par_bits      (par_bits),
      .tail_valid    (tail_valid),
      .tail_sys      (tail_sys),
      .tail_par      (tail_par),
      .flush_done    (flush_done)
  );

  // ===========================================================================
  // Circular buffer
  // ===========================================================================
  logic                      sys_re;
  logic     [SYS_ADDR_W-1:0] sys_raddr;
  cb_word_t                  sys_rdata;
  logic                      par_re;
  logic     [PAR_ADDR_W-1:0] par_raddr;
  cb_word_t                  par_rdata;

  ptd_enc_cbuf u_cbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (code_start),
      .buffer      (cb_wr_sel),
      .boundary_ofs(CB_OFS_W'(code_job.k) + CB_OFS_W'({code_job.memory, 1'b0})),
      .memory      (code_job.memory),
      .sys_valid   (sys_valid),
      .sys_half    (sys_half),
      .sys_bits    (sys_bits),
      .par_valid   (par_valid),
      .par_half    (par_half),
      .par_bits    (par_bits),
      .tail_valid  (tail_valid),
      .tail_sys    (tail_sys),
      .tail_par    (tail_par),
      .flush_done  (flush_done),
      .sys_re      (sys_re),
      .sys_raddr   (sys_raddr),
      .sys_rdata   (sys_rdata),
      .par_re      (par_re),
      .par_raddr   (par_raddr),
      .par_rdata   (par_rdata)
  );

  // ===========================================================================
  // Rate match stage
  // ===========================================================================
  logic  beat_room;
  logic  beat_push;
  beat_t beat_data;
  logic  beat_last;

  ptd_rate_match u_rate_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup_start(code_start),
      .setup_set  (cb_wr_sel),
      .setup_job  (code_job),
      .setup_busy (setup_busy),
      .setup_ready(setup_ready),
      .start      (rate_start),
      .buffer     (cb_rd_sel),
      .job        (rate_job),
      .done       (rate_done),
      .sys_re     (sys_re),
      .sys_raddr  (sys_raddr),
      .sys_rdata  (sys_rdata),
      .par_re     (par_re),
      .par_raddr  (par_raddr),
      .par_rdata  (par_rdata),
      .room       (beat_room),
      .push       (beat_push),
      .push_data  (beat_data),
      .push_last  (beat_last)
  );

  // ===========================================================================
  // Write stage
  // ===========================================================================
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
      .rsp_done      (write_rsp_done),
      .rsp_err       (write_rsp_err),
      .rsp_resp      (write_rsp_resp),
      .complete      (write_complete),
      .complete_ready(job_out.ready),
      .req_valid     (out_wr.req_valid),
      .req_ready     (out_wr.req_ready),
      .req_addr      (out_wr.req_addr),
      .req_len       (out_wr.req_len),
      .data_valid    (out_wr.data_valid),
      .data_ready    (out_wr.data_ready),
      .data          (out_wr.data),
      .data_last     (out_wr.data_last),
      .wr_rsp_valid  (out_wr.rsp_valid),
      .wr_rsp_ready  (out_wr.rsp_ready),
      .wr_rsp_err    (out_wr.rsp_err),
      .wr_rsp_resp   (out_wr.rsp_resp)
  );

endmodule
