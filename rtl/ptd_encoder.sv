// =============================================================================
// ptd_encoder.sv : pipelined turbo encoder and rate matcher
// =============================================================================

// Jobs wait in a ring of tokens in arrival order. Each stage works on its own
// job and passes it on by moving its pointer, so a job's input is read while
// earlier jobs are encoded, rate matched and written. A job whose status is
// not OK is passed through every stage without work.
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

  localparam int unsigned PTR_W = SLOT_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  // ===========================================================================
  // Token ring
  // ===========================================================================
  enc_job_t  [SLOTS-1:0] slot;
  in_addr_t  [SLOTS-1:0] slot_in_base;
  in_rows_t  [SLOTS-1:0] slot_in_rows;
  sys_addr_t [SLOTS-1:0] slot_sys_base;
  par_addr_t [SLOTS-1:0] slot_par_base;
  logic      [SLOTS-1:0] slot_words;
  logic      [SLOTS-1:0] slot_skipped;
  logic      [SLOTS-1:0] slot_prepped;

  ptr_t                  tail;
  ptr_t                  issue_ptr;
  ptr_t                  loaded_ptr;
  ptr_t                  prep_ptr;
  ptr_t                  code_ptr;
  ptr_t                  coded_ptr;
  ptr_t                  setup_ptr;
  ptr_t                  rate_ptr;
  ptr_t                  head;
  logic                  accept;

  enc_job_t              issue_job;
  // The set-up reads only the status, mode, K, f1 and f2 of its job
  /* verilator lint_off UNUSEDSIGNAL */
  enc_job_t              prep_job;
  /* verilator lint_on UNUSEDSIGNAL */
  enc_job_t              code_job;
  enc_job_t              setup_job;
  enc_job_t              rate_job;
  enc_job_t              write_job;

  assign job_in.ready = (tail - head) != PTR_W'(SLOTS);
  assign accept       = job_in.valid && job_in.ready;

  assign issue_job    = slot[issue_ptr[SLOT_W-1:0]];
  assign prep_job     = slot[prep_ptr[SLOT_W-1:0]];
  assign code_job     = slot[code_ptr[SLOT_W-1:0]];
  assign setup_job    = slot[setup_ptr[SLOT_W-1:0]];
  assign rate_job     = slot[rate_ptr[SLOT_W-1:0]];
  assign write_job    = slot[head[SLOT_W-1:0]];

  // ===========================================================================
  // Stage signals
  // ===========================================================================
  logic             issue_take;
  logic             issue_alloc;
  in_addr_t         issue_base;
  in_rows_t         issue_rows;
  logic             loaded;
  logic             loaded_failed;
  logic       [1:0] loaded_resp;
  logic             release_valid;
  in_rows_t         release_rows;

  logic             prep_wanted;
  logic             prep_ready;
  logic             prep_take;
  logic             prep_out_valid;
  logic             prep_pop;

  logic             code_ready;
  logic             code_start;
  logic             code_skip;
  logic             lanes_idle;
  logic             lanes_finishing;
  logic             lanes_rows_done;
  in_rows_t         lanes_rows;
  slot_t            lanes_slot;
  logic             tbl_done;
  logic             tbl_failed;
  logic       [1:0] tbl_resp;
  logic             tbl_bad;

  logic             sys_close;
  logic             par_close;
  logic       [2:0] sys_closed;
  logic       [2:0] par_closed;
  logic             coded_leave;

  logic             setup_start;
  logic             setup_busy;
  logic       [1:0] setup_ready;
  logic             rate_start;
  logic             rate_skip;
  logic             rate_busy;
  logic             rate_stop;

  logic             write_idle;
  logic             write_start;
  logic             write_leave;

  // ===========================================================================
  // Circular-buffer words
  // ===========================================================================
  sys_addr_t        sys_alloc;
  par_addr_t        par_alloc;
  sys_count_t       sys_free;
  par_count_t       par_free;
  sys_count_t       code_sys_words;
  par_count_t       code_par_words;
  logic             words_back;
  sys_count_t       back_sys_words;
  par_count_t       back_par_words;

  assign code_sys_words = sys_words_of(code_job.k, code_job.memory);
  assign code_par_words = par_words_of(code_job.k, code_job.memory);
  assign back_sys_words = sys_words_of(rate_job.k, rate_job.memory);
  assign back_par_words = par_words_of(rate_job.k, rate_job.memory);

  // Words come back when the last needed word has been read, or when a job
  // that failed after its encode passes the rate matcher
  assign words_back = rate_stop || (rate_skip && slot_words[rate_ptr[SLOT_W-1:0]]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sys_alloc <= '0;
      par_alloc <= '0;
      sys_free  <= sys_count_t'(SYS_DEPTH);
      par_free  <= par_count_t'(PAR_DEPTH);
    end else begin
      if (code_start) begin
        sys_alloc <= sys_alloc + sys_addr_t'(code_sys_words);
        par_alloc <= par_alloc + par_addr_t'(code_par_words);
      end
      sys_free <= sys_free - (code_start ? code_sys_words : '0)
                + (words_back ? back_sys_words : '0);
      par_free <= par_free - (code_start ? code_par_words : '0)
                + (words_back ? back_par_words : '0);
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail       <= '0;
      issue_ptr  <= '0;
      loaded_ptr <= '0;
      prep_ptr   <= '0;
      code_ptr   <= '0;
      coded_ptr  <= '0;
      setup_ptr  <= '0;
      rate_ptr   <= '0;
      head       <= '0;
      rate_busy  <= 1'b0;
      sys_closed <= '0;
      par_closed <= '0;
      lanes_rows <= '0;
    end else begin
      if (accept) tail <= tail + 1'b1;
      if (issue_take) issue_ptr <= issue_ptr + 1'b1;
      if (loaded) loaded_ptr <= loaded_ptr + 1'b1;
      if (prep_take) prep_ptr <= prep_ptr + 1'b1;
      if (code_start || code_skip) code_ptr <= code_ptr + 1'b1;
      if (code_start) lanes_rows <= slot_in_rows[code_ptr[SLOT_W-1:0]];
      if (coded_leave) coded_ptr <= coded_ptr + 1'b1;
      if (setup_start) setup_ptr <= setup_ptr + 1'b1;
      if (rate_start) rate_busy <= 1'b1;
      if (rate_stop) rate_busy <= 1'b0;
      if (rate_stop || rate_skip) rate_ptr <= rate_ptr + 1'b1;
      if (write_leave) head <= head + 1'b1;
      sys_closed <= sys_closed + 3'(sys_close)
                  - 3'(coded_leave && !slot_skipped[coded_ptr[SLOT_W-1:0]]);
      par_closed <= par_closed + 3'(par_close)
                  - 3'(coded_leave && !slot_skipped[coded_ptr[SLOT_W-1:0]]);
    end
  end

  // ===========================================================================
  // Tokens and outcomes
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (accept) begin
      slot[tail[SLOT_W-1:0]]         <= enc_job_of(job_in.job);
      slot_in_rows[tail[SLOT_W-1:0]] <= '0;
      slot_words[tail[SLOT_W-1:0]]   <= 1'b0;
      slot_skipped[tail[SLOT_W-1:0]] <= 1'b0;
    end
    if (issue_alloc) begin
      slot_in_base[issue_ptr[SLOT_W-1:0]] <= issue_base;
      slot_in_rows[issue_ptr[SLOT_W-1:0]] <= issue_rows;
    end
    if (loaded && loaded_failed) begin
      slot[loaded_ptr[SLOT_W-1:0]].status    <= ST_DMA_ERR;
      slot[loaded_ptr[SLOT_W-1:0]].err_field <= dma_detail(XFER_ENC_IN, loaded_resp);
    end
    if (prep_take) slot_prepped[prep_ptr[SLOT_W-1:0]] <= prep_wanted;
    if (code_start) begin
      slot_sys_base[code_ptr[SLOT_W-1:0]] <= sys_alloc;
      slot_par_base[code_ptr[SLOT_W-1:0]] <= par_alloc;
      slot_words[code_ptr[SLOT_W-1:0]]    <= 1'b1;
    end
    if (code_skip) slot_skipped[code_ptr[SLOT_W-1:0]] <= 1'b1;
    if (tbl_done && tbl_failed) begin
      slot[lanes_slot].status    <= ST_DMA_ERR;
      slot[lanes_slot].err_field <= dma_detail(XFER_TABLE, tbl_resp);
    end else if (tbl_done && tbl_bad) begin
      slot[lanes_slot].status    <= ST_BAD_TABLE;
      slot[lanes_slot].err_field <= '0;
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic           inbuf_we;
  in_addr_t       inbuf_waddr;
  beat_t          inbuf_wdata;
  logic           tbl_valid;
  logic           tbl_ready;
  beat_t          tbl_data;
  logic           tbl_last;
  logic           tbl_err;
  logic     [1:0] tbl_data_resp;

  // Rows come back in job order: after the last group's read, or at a skip
  assign release_valid = lanes_rows_done || code_skip;
  assign release_rows  = code_skip ? slot_in_rows[code_ptr[SLOT_W-1:0]] : lanes_rows;

  ptd_enc_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_ptr != tail),
      .issue_job    (issue_job),
      .issue_take   (issue_take),
      .issue_alloc  (issue_alloc),
      .issue_base   (issue_base),
      .issue_rows   (issue_rows),
      .loaded       (loaded),
      .loaded_failed(loaded_failed),
      .loaded_resp  (loaded_resp),
      .release_valid(release_valid),
      .release_rows (release_rows),
      .req_valid    (in_rd.req_valid),
      .req_ready    (in_rd.req_ready),
      .req_addr     (in_rd.req_addr),
      .req_len      (in_rd.req_len),
      .data_valid   (in_rd.data_valid),
      .data_ready   (in_rd.data_ready),
      .data         (in_rd.data),
      .data_last    (in_rd.data_last),
      .data_err     (in_rd.data_err),
      .data_resp    (in_rd.data_resp),
      .buf_we       (inbuf_we),
      .buf_waddr    (inbuf_waddr),
      .buf_wdata    (inbuf_wdata),
      .tbl_valid    (tbl_valid),
      .tbl_ready    (tbl_ready),
      .tbl_data     (tbl_data),
      .tbl_last     (tbl_last),
      .tbl_err      (tbl_err),
      .tbl_resp     (tbl_data_resp)
  );

  // ===========================================================================
  // Input ring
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
  // Lane set-up ahead of the encode stage
  // ===========================================================================
  // Every job passes this pointer in ring order, and only a QPP job that is
  // still OK takes a set-up. A job that fails later gives its set-up back
  // when it is skipped.
  k_t [ENC_LANES-1:0] pi_start;
  k_t [ENC_LANES-1:0] step_start;
  k_t                 step_delta;

  assign prep_wanted = prep_job.status == ST_OK && prep_job.ilv_mode == ILV_QPP;
  assign prep_take   = prep_ptr != tail && (!prep_wanted || prep_ready);
  assign prep_pop    = (code_start || code_skip) && slot_prepped[code_ptr[SLOT_W-1:0]];

  ptd_enc_prep u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (prep_ptr != tail && prep_wanted),
      .in_ready  (prep_ready),
      .k         (prep_job.k),
      .f1        (prep_job.f1),
      .f2        (prep_job.f2),
      .out_valid (prep_out_valid),
      .out_pop   (prep_pop),
      .pi_start  (pi_start),
      .step_start(step_start),
      .step_delta(step_delta)
  );

  // ===========================================================================
  // Encode stage
  // ===========================================================================
  // Readiness is registered and holds only while the pointer stays, because
  // every resource it counts can only grow until this stage takes it.
  logic code_ok_q;
  logic code_qpp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_ready <= 1'b0;
      code_ok_q  <= 1'b0;
      code_qpp_q <= 1'b0;
    end else begin
      code_ready <= code_ptr != loaded_ptr && code_ptr != prep_ptr && !code_start && !code_skip
                 && (!slot_prepped[code_ptr[SLOT_W-1:0]] || prep_out_valid)
                 && (code_job.status != ST_OK
                     || (sys_free >= code_sys_words && par_free >= code_par_words));
      code_ok_q <= code_job.status == ST_OK;
      code_qpp_q <= code_job.ilv_mode == ILV_QPP;
    end
  end

  assign code_start = code_ready && code_ok_q && (lanes_idle || (lanes_finishing && code_qpp_q));
  assign code_skip  = code_ready && !code_ok_q && lanes_idle;

  always_ff @(posedge clk) begin
    if (code_start) lanes_slot <= code_ptr[SLOT_W-1:0];
  end

  logic                        cb_valid;
  logic                        cb_first;
  logic                        cb_last;
  logic                        cb_half;
  logic      [  ENC_LANES-1:0] cb_sys_bits;
  logic      [2*ENC_LANES-1:0] cb_par_bits;
  logic      [  TAIL_BITS-1:0] cb_tail_sys;
  logic      [  TAIL_BITS-1:0] cb_tail_par;
  logic      [            1:0] cb_memory;
  sys_addr_t                   cb_sys_base;
  par_addr_t                   cb_par_base;
  logic      [   CB_OFS_W-1:0] cb_boundary_ofs;

  ptd_enc_core u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (code_start),
      .job            (code_job),
      .in_base        (slot_in_base[code_ptr[SLOT_W-1:0]]),
      .sys_base       (sys_alloc),
      .par_base       (par_alloc),
      .pi_start       (pi_start),
      .step_start     (step_start),
      .step_delta     (step_delta),
      .idle           (lanes_idle),
      .finishing      (lanes_finishing),
      .rows_done      (lanes_rows_done),
      .tbl_done       (tbl_done),
      .tbl_failed     (tbl_failed),
      .tbl_resp       (tbl_resp),
      .tbl_bad        (tbl_bad),
      .tbl_data_valid (tbl_valid),
      .tbl_data_ready (tbl_ready),
      .tbl_data       (tbl_data),
      .tbl_data_last  (tbl_last),
      .tbl_data_err   (tbl_err),
      .tbl_data_resp  (tbl_data_resp),
      .nat_re         (nat_re),
      .nat_raddr      (nat_raddr),
      .nat_rdata      (nat_rdata),
      .bank_re        (bank_re),
      .bank_raddr     (bank_raddr),
      .bank_rdata     (bank_rdata),
      .cb_valid       (cb_valid),
      .cb_first       (cb_first),
      .cb_last        (cb_last),
      .cb_half        (cb_half),
      .cb_sys_bits    (cb_sys_bits),
      .cb_par_bits    (cb_par_bits),
      .cb_tail_sys    (cb_tail_sys),
      .cb_tail_par    (cb_tail_par),
      .cb_memory      (cb_memory),
      .cb_sys_base    (cb_sys_base),
      .cb_par_base    (cb_par_base),
      .cb_boundary_ofs(cb_boundary_ofs)
  );

  // A job leaves the encode stage when both its last words are written
  assign coded_leave = coded_ptr != code_ptr
                    && (slot_skipped[coded_ptr[SLOT_W-1:0]]
                        || (sys_closed != '0 && par_closed != '0));

  // ===========================================================================
  // Circular buffer
  // ===========================================================================
  logic      sys_re;
  sys_addr_t sys_raddr;
  cb_word_t  sys_rdata;
  logic      par_re;
  par_addr_t par_raddr;
  cb_word_t  par_rdata;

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

  // ===========================================================================
  // Rate match stage
  // ===========================================================================
  // Parameters are prepared at most two jobs ahead, one set per job parity
  assign setup_start = setup_ptr != tail && !setup_busy && (setup_ptr - rate_ptr) < PTR_W'(2);

  assign rate_start = rate_ptr != coded_ptr && !rate_busy && setup_ready[rate_ptr[0]]
                   && rate_job.status == ST_OK;
  assign rate_skip = rate_ptr != coded_ptr && !rate_busy && setup_ready[rate_ptr[0]]
                  && rate_job.status != ST_OK;

  logic  beat_room;
  logic  beat_push;
  beat_t beat_data;
  logic  beat_last;

  ptd_rate_match u_rate_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .setup_start   (setup_start),
      .setup_set     (setup_ptr[0]),
      .setup_job     (setup_job),
      .setup_free    (rate_start || rate_skip),
      .setup_free_set(rate_ptr[0]),
      .setup_busy    (setup_busy),
      .setup_ready   (setup_ready),
      .start         (rate_start),
      .set           (rate_ptr[0]),
      .sys_base      (slot_sys_base[rate_ptr[SLOT_W-1:0]]),
      .par_base      (slot_par_base[rate_ptr[SLOT_W-1:0]]),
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

  // ===========================================================================
  // Write stage
  // ===========================================================================
  // A write starts as soon as its job is being rate matched
  assign write_start = write_idle && head != tail && (head != rate_ptr || rate_busy);

  enc_done_t complete_job;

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
      .complete      (job_out.valid),
      .complete_job  (complete_job),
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

  assign job_out.job = job_of_done(complete_job);

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (SLOTS < 2 || !is_pow2(SLOTS)) begin : g_slots_check
    $error("SLOTS must be a power of two, at least 2");
  end

endmodule
