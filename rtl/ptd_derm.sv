// =============================================================================
// ptd_derm.sv : de-rate-matcher and HARQ combining, the load stage
// =============================================================================

module ptd_derm
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
#(
    parameter bit HARQ_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptd_job_if.dst job_in,
    ptd_job_if.src job_out,

    ptd_dma_rd_if.client in_rd,
    ptd_dma_rd_if.client harq_rd,
    ptd_dma_wr_if.client harq_wr,

    ptd_llr_wr_if.load llr,

    // write-back outcome of a token passed on before its write-back ended
    output logic       wb_note,
    output logic       wb_note_err,
    output logic [1:0] wb_note_resp
);

  localparam int unsigned IN_SLOTS = 4;
  localparam int unsigned IN_COUNT_W = $clog2(IN_SLOTS * BEAT_BYTES) + 1;
  localparam int unsigned HARQ_SLOTS = 4;
  localparam int unsigned HARQ_COUNT_W = $clog2(HARQ_SLOTS * BEAT_BYTES) + 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_HALF,
    ST_LOAD,
    ST_DRAIN,
    ST_WB,
    ST_FINISH,
    ST_OUT,
    ST_NOTE
  } state_e;

  // Read client progress
  typedef enum logic [1:0] {
    RD_IDLE,
    RD_REQ,
    RD_DATA,
    RD_DONE
  } rd_state_e;

  state_e state_q;
  job_t   job_q;
  logic   half_q;
  logic   copy_q;
  logic   handed_q;
  logic   combine;
  logic   combine_next;
  logic   harq_on;
  logic   harq_go;
  logic   read_err;
  logic   abort;
  logic   job_end;

  assign harq_on = HARQ_EN && (job_q.harq_mode == HARQ_STORE || job_q.harq_mode == HARQ_COMBINE);
  assign combine = HARQ_EN && (job_q.harq_mode == HARQ_COMBINE);
  assign combine_next = HARQ_EN && (job_in.job.harq_mode == HARQ_COMBINE);
  assign job_end = (state_q == ST_OUT) || (state_q == ST_NOTE);

  // ===========================================================================
  // Setup
  // ===========================================================================
  logic setup_start;
  logic setup_done;
  logic setup_pos_done;
  logic [WIN_COUNT_W-1:0] windows_eff;
  logic [SUBWIN_W-1:0] subwins;
  logic [LEN_W-1:0] last_steps;
  logic [TWO_M_W-1:0] two_m;
  logic [PHASE_W-1:0] period_ext;
  logic [UNIT_W-1:0] unit_count;
  logic [PATTERN_W-1:0] pattern;
  region_e start_region;
  logic [ENGINE_W-1:0] start_window;
  logic [SUBWIN_W-1:0] start_subwin;
  ncb_t start_pos;
  logic [PHASE_W-1:0] start_phase;

  assign setup_start = job_in.valid && job_in.ready && (job_in.job.status == ST_OK);

  ptd_derm_setup u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (setup_start),
      .k           (job_in.job.k),
      .windows     (job_in.job.windows),
      .memory      (job_in.job.memory),
      .k0          (job_in.job.k0),
      .punct_mask  (job_in.job.punct_mask),
      .punct_period(job_in.job.punct_period),
      .done        (setup_done),
      .pos_done    (setup_pos_done),
      .windows_eff (windows_eff),
      .subwins     (subwins),
      .last_steps  (last_steps),
      .two_m       (two_m),
      .period_ext  (period_ext),
      .unit_count  (unit_count),
      .pattern     (pattern),
      .start_region(start_region),
      .start_window(start_window),
      .start_subwin(start_subwin),
      .start_pos   (start_pos),
      .start_phase (start_phase)
  );

  // ===========================================================================
  // Input LLR read
  // ===========================================================================
  rd_state_e in_state_q;
  logic in_fire;
  beat_t in_window;
  logic [IN_COUNT_W-1:0] in_avail;
  logic [BEAT_OFS_W:0] in_consume;
  logic in_buf_ready;

  assign in_rd.req_valid  = (in_state_q == RD_REQ);
  assign in_rd.req_addr   = job_q.in_addr;
  assign in_rd.req_len    = dma_len_t'(job_q.e);
  assign in_rd.data_ready = (in_state_q == RD_DATA) && (abort || in_buf_ready);
  assign in_fire          = in_rd.data_valid && in_rd.data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_state_q <= RD_IDLE;
    end else begin
      unique case (in_state_q)
        // The read starts with the job, so the DMA buffer fills while the
        // job still waits for its setup and a free half. A combining job
        // requests it together with the HARQ read. Requested alone, the input
        // would take all eight DMA bursts, and the R channel would idle while
        // the first HARQ bursts wait for a free one.
        RD_IDLE: begin
          if ((setup_start && !combine_next) || harq_go) begin
            in_state_q <= RD_REQ;
          end
        end
        RD_REQ: begin
          if (in_rd.req_ready) begin
            in_state_q <= RD_DATA;
          end
        end
        RD_DATA: begin
          if (in_fire && in_rd.data_last) begin
            in_state_q <= RD_DONE;
          end
        end
        default: begin
          if (job_end) begin
            in_state_q <= RD_IDLE;
          end
        end
      endcase
    end
  end

  ptd_derm_bytes #(
      .SLOTS(IN_SLOTS)
  ) u_in_bytes (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (setup_start || abort),
      .in_valid(in_rd.data_valid && (in_state_q == RD_DATA) && !in_rd.data_err),
      .in_ready(in_buf_ready),
      .in_data (in_rd.data),
      .in_bytes(in_rd.data_bytes),
      .window  (in_window),
      .avail   (in_avail),
      .consume (in_consume)
  );

  // ===========================================================================
  // HARQ read
  // ===========================================================================
  // Combining starts at the unit that holds K0, so the old buffer is read in
  // two transfers: from that unit to the end, then from zero up to it. The
  // second is requested as soon as the first is accepted. The first is
  // requested as soon as the start position is known, well before the rest
  // of the set-up, so that its bursts share the first DMA slots with the
  // input read instead of queueing behind all of them.
  rd_state_e harq_state_q;
  logic harq_fire;
  logic harq_all_done;
  beat_t harq_window;
  logic [HARQ_COUNT_W-1:0] harq_avail;
  logic [BEAT_OFS_W:0] harq_consume;

  assign harq_all_done = !combine || (harq_state_q == RD_DONE);
  assign harq_fire = harq_rd.data_valid && harq_rd.data_ready;

  generate
    if (HARQ_EN) begin : g_harq_rd
      ncb_t ncb;
      logic harq_buf_ready;
      logic harq_second_q;
      logic harq_accept;
      logic harq_end;
      logic [1:0] harq_open_q;

      assign ncb = ncb_of(job_q.k, job_q.memory);
      assign harq_rd.req_valid = (harq_state_q == RD_REQ);
      assign harq_rd.req_addr = harq_second_q ? job_q.harq_addr :
          job_q.harq_addr + addr_t'(start_pos);
      assign harq_rd.req_len = harq_second_q ? dma_len_t'(start_pos) : dma_len_t'(ncb - start_pos);
      assign harq_rd.data_ready = (harq_open_q != '0) && (abort || harq_buf_ready);
      assign harq_accept = harq_rd.req_valid && harq_rd.req_ready;
      assign harq_end = harq_fire && harq_rd.data_last;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          harq_state_q  <= RD_IDLE;
          harq_second_q <= 1'b0;
          harq_open_q   <= '0;
        end else begin
          harq_open_q <= harq_open_q + 2'(harq_accept) - 2'(harq_end);
          unique case (harq_state_q)
            RD_IDLE: begin
              if (harq_go) begin
                harq_state_q  <= RD_REQ;
                harq_second_q <= 1'b0;
              end
            end
            RD_REQ: begin
              if (harq_rd.req_ready) begin
                if (!harq_second_q && start_pos != '0) begin
                  harq_second_q <= 1'b1;
                end else begin
                  harq_state_q <= RD_DATA;
                end
              end
            end
            RD_DATA: begin
              if (harq_end && harq_open_q == 2'd1) begin
                harq_state_q <= RD_DONE;
              end
            end
            default: begin
              if (job_end) begin
                harq_state_q <= RD_IDLE;
              end
            end
          endcase
        end
      end

      ptd_derm_bytes #(
          .SLOTS(HARQ_SLOTS)
      ) u_harq_bytes (
          .clk     (clk),
          .rst_n   (rst_n),
          .flush   (setup_start || abort),
          .in_valid(harq_rd.data_valid && (harq_open_q != '0) && !harq_rd.data_err),
          .in_ready(harq_buf_ready),
          .in_data (harq_rd.data),
          .in_bytes(harq_rd.data_bytes),
          .window  (harq_window),
          .avail   (harq_avail),
          .consume (harq_consume)
      );
    end else begin : g_no_harq_rd
      assign harq_rd.req_valid  = 1'b0;
      assign harq_rd.req_addr   = '0;
      assign harq_rd.req_len    = '0;
      assign harq_rd.data_ready = 1'b1;
      assign harq_state_q       = RD_IDLE;
      assign harq_window        = '0;
      assign harq_avail         = '0;
    end
  endgenerate

  assign harq_go = (state_q == ST_SETUP) && setup_pos_done && combine && !read_err;

  // Error beat on either read
  assign read_err = (in_fire && in_rd.data_err) || (harq_fire && harq_rd.data_err);
  assign abort = (state_q == ST_DRAIN);

  // ===========================================================================
  // Walk, expansion and row writes
  // ===========================================================================
  logic walk_start;
  logic walk_load;
  logic walk_active;
  logic walk_valid;
  logic walk_advance;
  chunk_t chunk;
  logic expand_ready;
  logic r_done;
  logic expand_idle;
  tail_t tail;
  logic row_room;
  logic [1:0] row_push;
  row_entry_t [1:0] row_entry;
  logic rows_idle;
  logic wb_start;
  logic wb_advance;

  assign walk_start   = (state_q == ST_HALF && llr.free != '0) || wb_start;
  assign walk_load    = (state_q == ST_HALF);
  assign walk_advance = (state_q == ST_WB) ? wb_advance : expand_ready;

  ptd_derm_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (walk_start),
      .load_mode   (walk_load),
      .abort       (abort),
      .r_done      (r_done),
      .active      (walk_active),
      .windows     (windows_eff),
      .subwins     (subwins),
      .last_steps  (last_steps),
      .two_m       (two_m),
      .period_ext  (period_ext),
      .unit_count  (unit_count),
      .k0          (job_q.k0),
      .start_region(walk_load ? start_region : REGION_SYS),
      .start_window(walk_load ? start_window : '0),
      .start_subwin(walk_load ? start_subwin : '0),
      .start_pos   (walk_load ? start_pos : '0),
      .start_phase (walk_load ? start_phase : '0),
      .valid       (walk_valid),
      .advance     (walk_advance),
      .chunk       (chunk)
  );

  ptd_derm_expand #(
      .IN_COUNT_W  (IN_COUNT_W),
      .HARQ_COUNT_W(HARQ_COUNT_W)
  ) u_expand (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (walk_start && walk_load),
      .flush       (abort),
      .e           (job_q.e),
      .pattern     (pattern),
      .in_shift    (job_q.in_shift),
      .combine     (combine),
      .two_m       (two_m),
      .chunk_valid (walk_valid && state_q == ST_LOAD),
      .chunk_ready (expand_ready),
      .chunk       (chunk),
      .in_window   (in_window),
      .in_avail    (in_avail),
      .in_consume  (in_consume),
      .harq_window (harq_window),
      .harq_avail  (harq_avail),
      .harq_consume(harq_consume),
      .row_room    (row_room),
      .row_push    (row_push),
      .row_entry   (row_entry),
      .r_done      (r_done),
      .idle        (expand_idle),
      .tail        (tail)
  );

  logic rows_we;
  logic [CH_BANK_W-1:0] rows_bank;
  logic [CH_ROW_W-1:0] rows_row;
  lanes_t rows_data;
  logic rows_re;
  logic [CH_BANK_W-1:0] rows_rbank;
  logic [CH_ROW_W-1:0] rows_rrow;

  ptd_derm_rows u_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(abort),
      .push (row_push),
      .entry(row_entry),
      .room (row_room),
      .idle (rows_idle),
      .we   (rows_we),
      .bank (rows_bank),
      .row  (rows_row),
      .data (rows_data),
      .re   (rows_re),
      .rbank(rows_rbank),
      .rrow (rows_rrow),
      .rdata(llr.rdata)
  );

  // ===========================================================================
  // HARQ write-back
  // ===========================================================================
  logic wb_done;
  logic wb_err;
  logic [1:0] wb_resp;
  logic wb_re;
  logic [CH_BANK_W-1:0] wb_rbank;
  logic [CH_ROW_W-1:0] wb_rrow;
  logic load_done;

  assign load_done = !walk_active && expand_idle && rows_idle && in_state_q == RD_DONE &&
      harq_all_done;
  // A copied load starts its write-back from the copy once the token is
  // marked loaded
  assign wb_start = copy_q ? (state_q == ST_FINISH) :
      ((state_q == ST_LOAD) && load_done && !read_err && harq_on);

  generate
    if (HARQ_EN) begin : g_wb
      ptd_derm_wb u_wb (
          .clk            (clk),
          .rst_n          (rst_n),
          .start          (wb_start),
          .harq_addr      (job_q.harq_addr),
          .ncb            (ncb_of(job_q.k, job_q.memory)),
          .two_m          (two_m),
          .done           (wb_done),
          .err            (wb_err),
          .resp           (wb_resp),
          .chunk_valid    (walk_valid && state_q == ST_WB),
          .chunk_advance  (wb_advance),
          .chunk_region   (chunk.region),
          .chunk_len      (chunk.len),
          .chunk_upper    (chunk.upper),
          .chunk_unit_last(chunk.unit_last),
          .chunk_bank     (chunk.bank),
          .chunk_slot     (chunk.slot),
          .re             (wb_re),
          .rbank          (wb_rbank),
          .rrow           (wb_rrow),
          .rdata          (llr.rdata),
          .tail           (tail),
          .harq_wr        (harq_wr)
      );
    end else begin : g_no_wb
      ptd_dma_wr_idle u_harq_wr_idle (.port(harq_wr));
      assign wb_done    = 1'b0;
      assign wb_err     = 1'b0;
      assign wb_resp    = RESP_OKAY;
      assign wb_advance = 1'b0;
      assign wb_re      = 1'b0;
      assign wb_rbank   = '0;
      assign wb_rrow    = '0;
    end
  endgenerate

  // ===========================================================================
  // Channel-store port
  // ===========================================================================
  assign llr.we      = rows_we;
  assign llr.half    = half_q;
  assign llr.bank    = rows_bank;
  assign llr.row     = rows_row;
  assign llr.data    = rows_data;
  assign llr.copy    = copy_q && (state_q == ST_LOAD);
  assign llr.re      = (state_q == ST_WB) ? wb_re : rows_re;
  assign llr.rhalf   = (state_q == ST_WB) ? (half_q ^ copy_q) : half_q;
  assign llr.rbank   = (state_q == ST_WB) ? wb_rbank : rows_rbank;
  assign llr.rrow    = (state_q == ST_WB) ? wb_rrow : rows_rrow;
  assign llr.tail    = tail;
  assign llr.tail_we = (state_q == ST_FINISH);
  assign llr.loaded  = (state_q == ST_FINISH);

  // ===========================================================================
  // Job sequence
  // ===========================================================================
  logic drain_done;

  assign drain_done = (in_state_q != RD_REQ && in_state_q != RD_DATA) &&
      (harq_state_q != RD_REQ && harq_state_q != RD_DATA) && rows_idle;

  assign job_in.ready = (state_q == ST_IDLE);
  assign job_out.valid = (state_q == ST_OUT) ||
      (copy_q && !handed_q && (state_q == ST_WB || state_q == ST_NOTE));
  assign job_out.job = job_q;

  assign wb_note = (state_q == ST_NOTE) && handed_q;
  assign wb_note_err = wb_err;
  assign wb_note_resp = wb_resp;

  // With both halves free, a combining or storing job writes every row to
  // both. Its token then leaves for the decoder at the end of the reads while
  // the write-back reads the copy, and the outcome follows on wb_note.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      half_q   <= 1'b0;
      copy_q   <= 1'b0;
      handed_q <= 1'b0;
    end else begin
      if (job_out.valid && job_out.ready) begin
        handed_q <= 1'b1;
      end
      unique case (state_q)
        ST_IDLE: begin
          copy_q   <= 1'b0;
          handed_q <= 1'b0;
          if (job_in.valid) begin
            state_q <= (job_in.job.status == ST_OK) ? ST_SETUP : ST_OUT;
          end
        end
        ST_SETUP: begin
          if (read_err) begin
            state_q <= ST_DRAIN;
          end else if (setup_done) begin
            state_q <= ST_HALF;
          end
        end
        ST_HALF: begin
          if (read_err) begin
            state_q <= ST_DRAIN;
          end else if (llr.free != '0) begin
            state_q <= ST_LOAD;
            half_q  <= !llr.free[0];
            copy_q  <= harq_on && (llr.free == 2'b11);
          end
        end
        ST_LOAD: begin
          if (read_err) begin
            state_q <= ST_DRAIN;
          end else if (load_done) begin
            state_q <= (harq_on && !copy_q) ? ST_WB : ST_FINISH;
          end
        end
        ST_DRAIN: begin
          if (drain_done) begin
            state_q <= ST_OUT;
          end
        end
        ST_WB: begin
          if (wb_done) begin
            if (copy_q) begin
              state_q <= ST_NOTE;
            end else begin
              state_q <= wb_err ? ST_OUT : ST_FINISH;
            end
          end
        end
        ST_FINISH: state_q <= copy_q ? ST_WB : ST_OUT;
        ST_NOTE: begin
          if (handed_q) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (job_out.ready) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Token outcome
  always_ff @(posedge clk) begin
    if (job_in.valid && job_in.ready) begin
      job_q <= job_in.job;
      if (job_in.job.status == ST_OK) begin
        job_q.harq_state <= HARQ_UNCHANGED;
      end
    end else begin
      if (read_err && (state_q == ST_SETUP || state_q == ST_HALF || state_q == ST_LOAD)) begin
        job_q.status <= ST_DMA_ERR;
        job_q.err_field <= (in_fire && in_rd.data_err) ?
            {2'b00, in_rd.data_resp, XFER_INPUT} : {2'b00, harq_rd.data_resp, XFER_HARQ_RD};
      end
      if (state_q == ST_WB && wb_done && !copy_q) begin
        if (wb_err) begin
          job_q.status     <= ST_DMA_ERR;
          job_q.err_field  <= {2'b00, wb_resp, XFER_HARQ_WR};
          job_q.harq_state <= HARQ_UNDEFINED;
        end else begin
          job_q.harq_state <= HARQ_UPDATED;
        end
      end
      if (state_q == ST_FINISH) begin
        job_q.ch_half <= half_q;
        if (copy_q) begin
          job_q.harq_state <= HARQ_PENDING;
        end
      end
    end
  end

endmodule
