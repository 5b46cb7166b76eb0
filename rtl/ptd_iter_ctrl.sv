// =============================================================================
// ptd_iter_ctrl.sv : decode stage sequencing and early stop
// =============================================================================

module ptd_iter_ctrl
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
          ptd_job_if.dst             job_in,
          ptd_job_if.src             job_out,
          ptd_half_if.ctrl           half,
          ptd_siso_ctl_if.ctrl       siso,
          ptd_hd_rd_if.reader        crc_rd,
    input logic                      set_release,
    input logic                      set_release_set,
    input logic                      wb_note,
    input logic                      wb_note_err,
    input logic                [1:0] wb_note_resp
);

  typedef enum logic [2:0] {
    CTRL_IDLE   = 3'd0,
    CTRL_START  = 3'd1,
    CTRL_RUN    = 3'd2,
    CTRL_DRAIN  = 3'd3,
    CTRL_CHECK  = 3'd4,
    CTRL_FINISH = 3'd5
  } ctrl_state_e;

  localparam int unsigned COUNT_W = HALF_W + 1;

  // ===========================================================================
  // Shadow job
  // ===========================================================================
  job_t                     shadow;
  logic                     shadow_valid;
  logic                     shadow_ready;
  k_t                       shadow_steps;
  k_t                       steps;
  subwin_t                  subwins;
  logic    [PAIR_CNT_W-1:0] pairs;

  assign job_in.ready = !shadow_valid;

  // Window length by shift, since M is a power of two
  always_comb begin
    unique case (shadow.windows)
      4'd1:    shadow_steps = shadow.k;
      4'd2:    shadow_steps = shadow.k >> 1;
      4'd4:    shadow_steps = shadow.k >> 2;
      default: shadow_steps = shadow.k >> 3;
    endcase
  end

  always_ff @(posedge clk) begin
    if (job_in.valid && job_in.ready) shadow <= job_in.job;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_ready <= 1'b0;
      steps        <= '0;
      subwins      <= '0;
      pairs        <= '0;
    end else if (job_in.valid && job_in.ready) begin
      shadow_ready <= 1'b0;
    end else if (shadow_valid && !shadow_ready) begin
      shadow_ready <= 1'b1;
      steps        <= shadow_steps;
      subwins      <= SUBWIN_CNT_W'((shadow_steps + k_t'(SUBWIN - 1)) >> 5);
      pairs        <= PAIR_CNT_W'(shadow_steps >> 1);
    end
  end

  assign siso.windows   = shadow.windows;
  assign siso.memory    = shadow.memory;
  assign siso.poly_fb   = shadow.poly_fb;
  assign siso.poly_ff   = shadow.poly_ff;
  assign siso.dec_shift = shadow.dec_shift;
  assign siso.ch_half   = shadow.ch_half;
  assign siso.steps     = steps;
  assign siso.subwins   = subwins;
  assign siso.pairs     = pairs;

  // ===========================================================================
  // Active job state
  // ===========================================================================
  ctrl_state_e               state;
  job_t                      job;
  logic        [ HALF_W-1:0] half_now;
  logic        [ HALF_W-1:0] half_next;
  logic        [COUNT_W-1:0] half_count;
  logic                      half_done_q;
  logic                      crc_on;
  logic                      at_limit;
  logic                      stable;
  logic                      candidate;
  logic                      candidate_pending;
  logic                      candidate_pass;
  logic        [FLIPS_W-1:0] flips_prev;
  logic        [        1:0] reserved;
  logic                      half_complete;
  logic                      start_ok;
  logic                      fail_pass;
  logic                      finish;

  // Write-back outcome of a job whose token left the load stage early
  logic                      note_q;
  logic                      note_err_q;
  logic        [        1:0] note_resp_q;
  logic                      note_wait;
  logic                      wb_failed;

  // Output decisions
  logic        [ HALF_W-1:0] out_half;
  stop_e                     out_reason;
  logic                      out_pass;
  logic        [FLIPS_W-1:0] out_flips;
  logic                      out_stable;
  logic                      out_valid;
  job_t                      out_job;

  // CRC checker
  logic                      crc_setup;
  logic                      crc_start;
  logic                      crc_set;
  logic                      crc_busy;
  logic                      crc_done;
  logic                      crc_pass;

  assign half_count = COUNT_W'(half_now) + 1'b1;
  assign half_next = half_now + 1'b1;
  assign crc_on = (job.crc_len != '0);
  assign at_limit = (half_count >= COUNT_W'(job.half_limit));
  assign stable = job.stab_en && (half_count >= COUNT_W'(job.min_half)) && (siso.flips == '0);
  assign half_complete = siso.done || half_done_q;
  assign candidate_pass = candidate && !candidate_pending && crc_pass;
  assign start_ok = siso.ready && !reserved[half_now[0]] && !half.half_start;

  // A job that decoded while its HARQ write-back ran is passed on only with
  // the outcome, so a failed write-back still ends it with DMA_ERR and no
  // output write is started.
  assign note_wait = (job.harq_state == HARQ_PENDING) && !note_q;
  assign wb_failed = (job.harq_state == HARQ_PENDING) && note_err_q;
  assign finish = (state == CTRL_FINISH) && !out_valid && !note_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_q      <= 1'b0;
      note_err_q  <= 1'b0;
      note_resp_q <= RESP_OKAY;
    end else if (wb_note) begin
      note_q      <= 1'b1;
      note_err_q  <= wb_note_err;
      note_resp_q <= wb_note_resp;
    end else if (finish && job.harq_state == HARQ_PENDING) begin
      note_q <= 1'b0;
    end
  end

  // A failed token that holds an interleaver set-up frees it as it is passed
  // on. The set-up is still the one of this token, because the AGU prepares
  // the next job only after the drop. A QPP token leaves the AGU before its
  // set-up is committed, so the drop waits for agu_ready.
  assign fail_pass = (state == CTRL_IDLE) && shadow_valid && shadow_ready &&
                     (shadow.status != ST_OK) && !out_valid &&
                     (!shadow.setup_held || half.agu_ready);
  assign half.job_drop = fail_pass && shadow.setup_held;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // While half-iteration h runs, the CRC of h - 1 (the candidate) is checked.
  // A pass abandons h and outputs h - 1, whose decisions sit in the other set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= CTRL_IDLE;
      shadow_valid      <= 1'b0;
      half_now          <= '0;
      half_done_q       <= 1'b0;
      candidate         <= 1'b0;
      candidate_pending <= 1'b0;
      flips_prev        <= '0;
      out_half          <= '0;
      out_reason        <= STOP_LIMIT;
      out_pass          <= 1'b0;
      out_flips         <= '0;
      out_stable        <= 1'b0;
      out_valid         <= 1'b0;
      half.job_switch   <= 1'b0;
      half.half_start   <= 1'b0;
      half.half_index   <= '0;
      half.constituent  <= 1'b0;
      half.hd_set       <= 1'b0;
      siso.scale        <= '0;
      siso.abandon      <= 1'b0;
      siso.release_half <= 1'b0;
      crc_setup         <= 1'b0;
      crc_start         <= 1'b0;
      crc_set           <= 1'b0;
    end else begin
      half.job_switch   <= 1'b0;
      half.half_start   <= 1'b0;
      siso.abandon      <= 1'b0;
      siso.release_half <= 1'b0;
      crc_setup         <= 1'b0;
      crc_start         <= 1'b0;

      if (job_in.valid && job_in.ready) shadow_valid <= 1'b1;
      if (job_out.valid && job_out.ready) out_valid <= 1'b0;
      if (crc_done) candidate_pending <= 1'b0;

      unique case (state)
        CTRL_IDLE: begin
          if (shadow_valid && shadow_ready) begin
            if (shadow.status != ST_OK) begin
              // Failed jobs keep their place in the order and touch nothing
              if (fail_pass) begin
                out_valid    <= 1'b1;
                shadow_valid <= 1'b0;
              end
            end else if (half.agu_ready && !crc_busy) begin
              shadow_valid    <= 1'b0;
              half.job_switch <= 1'b1;
              crc_setup       <= 1'b1;
              half_now        <= '0;
              half_done_q     <= 1'b0;
              candidate       <= 1'b0;
              state           <= CTRL_START;
            end
          end
        end

        CTRL_START: begin
          if (candidate_pass) begin
            out_half   <= half_now - 1'b1;
            out_reason <= STOP_CRC;
            out_pass   <= 1'b1;
            out_flips  <= flips_prev;
            state      <= CTRL_FINISH;
          end else if (start_ok) begin
            half.half_start  <= 1'b1;
            half.half_index  <= half_now;
            half.constituent <= half_now[0];
            half.hd_set      <= half_now[0];
            siso.scale       <= job.scale[half_now[HALF_W-2:0]];
            state            <= CTRL_RUN;
          end
        end

        CTRL_RUN: begin
          if (candidate_pass) begin
            out_half    <= half_now - 1'b1;
            out_reason  <= STOP_CRC;
            out_pass    <= 1'b1;
            out_flips   <= flips_prev;
            half_done_q <= 1'b0;
            if (half_complete) begin
              state <= CTRL_FINISH;
            end else begin
              siso.abandon <= 1'b1;
              state        <= CTRL_DRAIN;
            end
          end else if (half_complete && !(candidate && candidate_pending)) begin
            half_done_q <= 1'b0;
            if (stable || at_limit) begin
              out_half   <= half_now;
              out_flips  <= siso.flips;
              out_stable <= stable;
              if (crc_on) begin
                crc_start <= 1'b1;
                crc_set   <= half_now[0];
                state     <= CTRL_CHECK;
              end else begin
                out_reason <= stable ? STOP_STABLE : STOP_LIMIT;
                out_pass   <= 1'b0;
                state      <= CTRL_FINISH;
              end
            end else begin
              flips_prev <= siso.flips;
              half_now   <= half_next;
              candidate  <= crc_on && (half_count >= COUNT_W'(job.min_half));
              if (crc_on && (half_count >= COUNT_W'(job.min_half))) begin
                crc_start         <= 1'b1;
                crc_set           <= half_now[0];
                candidate_pending <= 1'b1;
              end

              // The next half-iteration starts at once when its set is free
              if (siso.ready && !reserved[half_next[0]]) begin
                half.half_start  <= 1'b1;
                half.half_index  <= half_next;
                half.constituent <= half_next[0];
                half.hd_set      <= half_next[0];
                siso.scale       <= job.scale[half_next[HALF_W-2:0]];
              end else begin
                state <= CTRL_START;
              end
            end
          end else if (siso.done) begin
            half_done_q <= 1'b1;
          end
        end

        CTRL_DRAIN: begin
          if (siso.done) state <= CTRL_FINISH;
        end

        CTRL_CHECK: begin
          if (crc_done) begin
            out_pass <= crc_pass;
            if (out_stable) out_reason <= STOP_STABLE;
            else if (crc_pass && (half_count >= COUNT_W'(job.min_half))) out_reason <= STOP_CRC;
            else out_reason <= STOP_LIMIT;
            state <= CTRL_FINISH;
          end
        end

        CTRL_FINISH: begin
          if (finish) begin
            out_valid         <= 1'b1;
            siso.release_half <= 1'b1;
            state             <= CTRL_IDLE;
          end
        end

        default: state <= CTRL_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Job registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if ((state == CTRL_IDLE) && shadow_valid && shadow_ready && (shadow.status == ST_OK) &&
        half.agu_ready && !crc_busy) begin
      job <= shadow;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_pass) begin
      out_job <= shadow;
    end else if (finish) begin
      out_job                   <= job;
      out_job.hd_set            <= out_half[0];
      out_job.stats.half_used   <= out_half + 1'b1;
      out_job.stats.crc_checked <= crc_on;
      out_job.stats.crc_pass    <= out_pass;
      out_job.stats.stop_reason <= out_reason;
      out_job.stats.flips       <= out_flips;
      if (job.harq_state == HARQ_PENDING) begin
        out_job.harq_state <= note_err_q ? HARQ_UNDEFINED : HARQ_UPDATED;
        if (note_err_q) begin
          out_job.status    <= ST_DMA_ERR;
          out_job.err_field <= {2'b00, note_resp_q, XFER_HARQ_WR};
        end
      end
    end
  end

  assign job_out.valid = out_valid;
  assign job_out.job   = out_job;

  // ===========================================================================
  // Output-set reservation
  // ===========================================================================
  // A set handed to the output stage is held until the stage releases it. A
  // failed token is not read out, so its set stays free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      if (set_release) reserved[set_release_set] <= 1'b0;
      if (finish && !wb_failed) reserved[out_half[0]] <= 1'b1;
    end
  end

  // ===========================================================================
  // CRC
  // ===========================================================================
  ptd_iter_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .setup   (crc_setup),
      .crc_len (job.crc_len),
      .crc_poly(job.crc_poly),
      .k       (job.k),
      .start   (crc_start),
      .set     (crc_set),
      .busy    (crc_busy),
      .done    (crc_done),
      .pass    (crc_pass),
      .hd_rd   (crc_rd)
  );

endmodule
