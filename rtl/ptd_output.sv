// =============================================================================
// ptd_output.sv : hard-decision and soft-output writer
// =============================================================================

module ptd_output
  import ptd_pkg::*;
#(
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptd_job_if.dst job_in,
    ptd_job_if.src job_out,

    ptd_hd_rd_if.reader   hd_rd,
    ptd_soft_rd_if.reader soft_rd,

    ptd_dma_wr_if.client hard_wr,
    ptd_dma_wr_if.client soft_wr,

    output logic set_release,
    output logic set_release_set
);

  localparam int unsigned HD_WORD_W = 64;
  localparam int unsigned WORDS_BEAT = AXI_DATA_W / HD_WORD_W;
  localparam int unsigned WORD_LANE_W = $clog2(WORDS_BEAT);
  localparam int unsigned WORD_W = $clog2(K_MAX / HD_WORD_W);
  localparam int unsigned WORD_COUNT_W = WORD_W + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(K_MAX / AXI_DATA_W) + 1;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_RUN,
    OUT_DONE
  } out_state_e;

  out_state_e state_q;
  job_t job_q;
  logic start;

  assign start = job_in.valid && job_in.ready && (job_in.job.status == ST_OK);

  // ===========================================================================
  // Hard-decision reads
  // ===========================================================================
  logic [WORD_COUNT_W-1:0] words;
  logic [BEAT_COUNT_W-1:0] beats;
  logic [WORD_COUNT_W-1:0] word_q;
  logic [FIFO_COUNT_W-1:0] credit_q;
  logic read_q;
  logic [WORD_COUNT_W-1:0] read_word_q;
  logic word_issue;
  logic beat_first;
  logic reads_done;

  assign words = WORD_COUNT_W'((job_q.k + k_t'(HD_WORD_W - 1)) >> $clog2(HD_WORD_W));
  assign beats = BEAT_COUNT_W'((job_q.k + k_t'(AXI_DATA_W - 1)) >> $clog2(AXI_DATA_W));
  assign beat_first = (word_q[WORD_LANE_W-1:0] == '0);
  assign word_issue = (state_q == OUT_RUN) && (word_q != words) && (!beat_first || credit_q != '0);
  assign reads_done = (word_q == words) && !read_q;

  assign hd_rd.re = word_issue;
  assign hd_rd.set = job_q.hd_set;
  assign hd_rd.word = WORD_W'(word_q);

  // ===========================================================================
  // Hard-decision beats
  // ===========================================================================
  logic [WORDS_BEAT-1:0][HD_WORD_W-1:0] assembly_q;
  logic [WORDS_BEAT-1:0][HD_WORD_W-1:0] assembly_next;
  logic beat_push;
  logic beat_pop;

  always_comb begin
    assembly_next = assembly_q;
    assembly_next[read_word_q[WORD_LANE_W-1:0]] = hd_rd.data;
  end

  assign beat_push = read_q && ((read_word_q[WORD_LANE_W-1:0] == WORD_LANE_W'(WORDS_BEAT - 1)) ||
                                (read_word_q == words - WORD_COUNT_W'(1)));

  beat_t [FIFO_DEPTH-1:0] fifo_q;
  logic [$clog2(FIFO_DEPTH)-1:0] fifo_wptr_q;
  logic [$clog2(FIFO_DEPTH)-1:0] fifo_rptr_q;
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic hard_req_done_q;
  logic [BEAT_COUNT_W-1:0] hard_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      word_q       <= '0;
      credit_q     <= FIFO_COUNT_W'(FIFO_DEPTH);
      read_q       <= 1'b0;
      fifo_wptr_q  <= '0;
      fifo_rptr_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      read_q <= word_issue;
      if (word_issue) begin
        word_q <= word_q + WORD_COUNT_W'(1);
      end
      credit_q <= credit_q - FIFO_COUNT_W'(word_issue && beat_first) + FIFO_COUNT_W'(beat_pop);
      fifo_wptr_q <= fifo_wptr_q + 1'(beat_push);
      fifo_rptr_q <= fifo_rptr_q + 1'(beat_pop);
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(beat_push) - FIFO_COUNT_W'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (word_issue) begin
      read_word_q <= word_q;
    end
    if (read_q) begin
      assembly_q <= assembly_next;
    end
    if (beat_push) begin
      fifo_q[fifo_wptr_q] <= assembly_next;
    end
  end

  // ===========================================================================
  // Hard-decision write
  // ===========================================================================
  logic hard_rsp_q;

  assign hard_wr.req_valid  = (state_q == OUT_RUN) && !hard_req_done_q;
  assign hard_wr.req_addr   = job_q.out_addr;
  assign hard_wr.req_len    = dma_len_t'(job_q.k) >> 3;
  assign hard_wr.data_valid = hard_req_done_q && (fifo_count_q != '0);
  assign hard_wr.data       = fifo_q[fifo_rptr_q];
  assign hard_wr.data_last  = (hard_sent_q == beats - BEAT_COUNT_W'(1));
  assign hard_wr.rsp_ready  = (state_q == OUT_RUN);
  assign beat_pop           = hard_wr.data_valid && hard_wr.data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      hard_req_done_q <= 1'b0;
      hard_sent_q     <= '0;
      hard_rsp_q      <= 1'b0;
    end else begin
      if (hard_wr.req_valid && hard_wr.req_ready) begin
        hard_req_done_q <= 1'b1;
      end
      if (beat_pop) begin
        hard_sent_q <= hard_sent_q + BEAT_COUNT_W'(1);
      end
      if (hard_wr.rsp_valid && hard_wr.rsp_ready) begin
        hard_rsp_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Soft output
  // ===========================================================================
  logic soft_done;
  logic soft_read_done;
  logic soft_err_first;

  generate
    if (SOFT_OUT_EN) begin : g_soft
      logic started_q;
      logic read_done_q;
      logic req_done_q;
      logic sent_done_q;
      logic soft_on;
      logic rsp_q;
      beat_t [FIFO_DEPTH-1:0] skid_q;
      logic [FIFO_DEPTH-1:0] skid_last_q;
      logic [$clog2(FIFO_DEPTH)-1:0] skid_wptr_q;
      logic [$clog2(FIFO_DEPTH)-1:0] skid_rptr_q;
      logic [FIFO_COUNT_W-1:0] skid_count_q;
      logic skid_push;
      logic skid_pop;

      assign soft_on = job_q.soft_out;
      assign soft_rd.start = (state_q == OUT_RUN) && soft_on && !started_q && !soft_rd.busy;
      assign soft_rd.set = job_q.hd_set;
      assign soft_rd.ready = started_q && !read_done_q &&
          (skid_count_q < FIFO_COUNT_W'(FIFO_DEPTH));
      assign skid_push = soft_rd.valid && soft_rd.ready;

      assign soft_wr.req_valid = (state_q == OUT_RUN) && soft_on && !req_done_q;
      assign soft_wr.req_addr = job_q.soft_addr;
      assign soft_wr.req_len = dma_len_t'(job_q.k);
      assign soft_wr.data_valid = req_done_q && (skid_count_q != '0);
      assign soft_wr.data = skid_q[skid_rptr_q];
      assign soft_wr.data_last = skid_last_q[skid_rptr_q];
      assign soft_wr.rsp_ready = (state_q == OUT_RUN);
      assign skid_pop = soft_wr.data_valid && soft_wr.data_ready;

      always_ff @(posedge clk) begin
        if (!rst_n || start) begin
          started_q    <= 1'b0;
          read_done_q  <= 1'b0;
          req_done_q   <= 1'b0;
          sent_done_q  <= 1'b0;
          rsp_q        <= 1'b0;
          skid_wptr_q  <= '0;
          skid_rptr_q  <= '0;
          skid_count_q <= '0;
        end else begin
          if (soft_rd.start) begin
            started_q <= 1'b1;
          end
          if (skid_push && soft_rd.last) begin
            read_done_q <= 1'b1;
          end
          if (soft_wr.req_valid && soft_wr.req_ready) begin
            req_done_q <= 1'b1;
          end
          if (skid_pop && soft_wr.data_last) begin
            sent_done_q <= 1'b1;
          end
          if (soft_wr.rsp_valid && soft_wr.rsp_ready) begin
            rsp_q <= 1'b1;
          end
          skid_wptr_q  <= skid_wptr_q + 1'(skid_push);
          skid_rptr_q  <= skid_rptr_q + 1'(skid_pop);
          skid_count_q <= skid_count_q + FIFO_COUNT_W'(skid_push) - FIFO_COUNT_W'(skid_pop);
        end
      end

      always_ff @(posedge clk) begin
        if (skid_push) begin
          skid_q[skid_wptr_q]      <= soft_rd.data;
          skid_last_q[skid_wptr_q] <= soft_rd.last;
        end
      end

      assign soft_read_done = !soft_on || read_done_q;
      assign soft_done      = !soft_on || (sent_done_q && rsp_q);
      assign soft_err_first = soft_wr.rsp_valid && soft_wr.rsp_ready && soft_wr.rsp_err;
    end else begin : g_no_soft
      ptd_dma_wr_idle u_soft_wr_idle (.port(soft_wr));
      assign soft_rd.start  = 1'b0;
      assign soft_rd.set    = 1'b0;
      assign soft_rd.ready  = 1'b0;
      assign soft_read_done = 1'b1;
      assign soft_done      = 1'b1;
      assign soft_err_first = 1'b0;
    end
  endgenerate

  // ===========================================================================
  // Set release and completion
  // ===========================================================================
  logic released_q;
  logic release_now;
  logic hard_done;
  logic err_seen_q;

  assign release_now = (state_q == OUT_RUN) && !released_q && reads_done && soft_read_done;
  assign hard_done   = (hard_sent_q == beats) && hard_rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_release     <= 1'b0;
      set_release_set <= 1'b0;
      released_q      <= 1'b0;
    end else begin
      set_release     <= release_now;
      set_release_set <= job_q.hd_set;
      if (start) begin
        released_q <= 1'b0;
      end else if (release_now) begin
        released_q <= 1'b1;
      end
    end
  end

  assign job_in.ready  = (state_q == OUT_IDLE);
  assign job_out.valid = (state_q == OUT_DONE);
  assign job_out.job   = job_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= OUT_IDLE;
    end else begin
      unique case (state_q)
        OUT_IDLE: begin
          if (job_in.valid) begin
            state_q <= (job_in.job.status == ST_OK) ? OUT_RUN : OUT_DONE;
          end
        end
        OUT_RUN: begin
          if (released_q && hard_done && soft_done) begin
            state_q <= OUT_DONE;
          end
        end
        default: begin
          if (job_out.ready) begin
            state_q <= OUT_IDLE;
          end
        end
      endcase
    end
  end

  // The first failing write names the transfer
  logic hard_fail;
  logic soft_fail;

  assign hard_fail = hard_wr.rsp_valid && hard_wr.rsp_ready && hard_wr.rsp_err;
  assign soft_fail = soft_err_first;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      err_seen_q <= 1'b0;
    end else if (state_q == OUT_RUN && (hard_fail || soft_fail)) begin
      err_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_in.valid && job_in.ready) begin
      job_q <= job_in.job;
    end else if (state_q == OUT_RUN && !err_seen_q) begin
      if (hard_fail) begin
        job_q.status    <= ST_DMA_ERR;
        job_q.err_field <= {2'b00, hard_wr.rsp_resp, XFER_HARD};
      end else if (soft_fail) begin
        job_q.status    <= ST_DMA_ERR;
        job_q.err_field <= {2'b00, soft_wr.rsp_resp, XFER_SOFT};
      end
    end
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (FIFO_DEPTH < 2 || !is_pow2(FIFO_DEPTH)) begin : g_fifo_check
    $error("FIFO_DEPTH must be a power of two, at least 2");
  end

endmodule
