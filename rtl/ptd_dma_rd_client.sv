// =============================================================================
// ptd_dma_rd_client.sv : one DMA read client with its receive buffer
// =============================================================================

module ptd_dma_rd_client
  import ptd_pkg::*;
#(
    parameter int unsigned BUF_BEATS  = 32,
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned OUT_DEPTH  = 3,
    parameter int unsigned MAX_BURSTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Client request
    input  logic     req_valid,
    output logic     req_ready,
    input  addr_t    req_addr,
    input  dma_len_t req_len,

    // Client data
    output logic                 data_valid,
    input  logic                 data_ready,
    output beat_t                data,
    output logic  [BEAT_OFS_W:0] data_bytes,
    output logic                 data_last,
    output logic                 data_err,
    output logic  [         1:0] data_resp,

    // Burst request to the arbiter
    output logic                  issue_valid,
    output addr_t                 issue_addr,
    output logic  [AXI_LEN_W-1:0] issue_len,
    input  logic                  issue_grant,

    // R beat in the lookup stage
    input  logic                  beat_valid,
    input  logic [           1:0] beat_resp,
    input  logic                  beat_last,
    output logic                  beat_keep,
    output logic [BEAT_OFS_W-1:0] beat_shift,

    // Rotated beat in the store stage
    input logic  store_valid,
    input beat_t store_data
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;
  localparam int unsigned XFER_W = DMA_XFER_W;
  localparam int unsigned SPAN_W = DMA_LEN_W + 1;
  localparam int unsigned BURST_W = DMA_BURST_W;
  localparam int unsigned PAGE_W = DMA_PAGE_W;
  localparam int unsigned FREE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned USED_W = $clog2(SLOTS + 1);
  localparam int unsigned OPEN_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned STEP_W = $clog2(OUT_DEPTH + 1);
  localparam logic [BEAT_OFS_W:0] FULL_BEAT = (BEAT_OFS_W + 1)'(BEAT_BYTES);

  typedef logic [XFER_W-1:0] xfer_beats_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    beat_t               data;
    logic [BEAT_OFS_W:0] bytes;
    logic                last;
    logic                err;
    logic [1:0]          resp;
  } out_entry_t;

  // ===========================================================================
  // Transfer table
  // ===========================================================================
  // A slot is written at accept and freed when the output side has pushed
  // the transfer's last or error beat.
  logic                          accept;
  logic                          release_slot;
  logic                          req_ready_q;
  logic        [     USED_W-1:0] used_q;
  logic        [     USED_W-1:0] used_next;
  slot_t                         alloc_ptr_q;

  logic        [ BEAT_OFS_W-1:0] start_lane;
  xfer_beats_t                   mem_beats;
  xfer_beats_t                   out_beats;

  logic        [BEAT_ADDR_W-1:0] slot_beat_addr[SLOTS];
  xfer_beats_t                   slot_mem_beats[SLOTS];
  xfer_beats_t                   slot_out_beats[SLOTS];
  logic        [    BURST_W-1:0] slot_first    [SLOTS];
  logic        [ BEAT_OFS_W-1:0] slot_shift    [SLOTS];
  logic        [   BEAT_OFS_W:0] slot_tail     [SLOTS];
  logic                          slot_flush    [SLOTS];

  // Memory beats span the start offset, client beats do not
  assign accept = req_valid && req_ready_q;
  assign start_lane = req_addr[BEAT_OFS_W-1:0];
  assign mem_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(start_lane) + SPAN_W'(BEAT_BYTES - 1))
                             >> BEAT_OFS_W);
  assign out_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(BEAT_BYTES - 1)) >> BEAT_OFS_W);

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_beat_addr[alloc_ptr_q] <= req_addr[ADDR_W-1:BEAT_OFS_W];
      slot_mem_beats[alloc_ptr_q] <= mem_beats;
      slot_out_beats[alloc_ptr_q] <= out_beats;
      slot_first[alloc_ptr_q] <= dma_burst_length(mem_beats, req_addr[BEAT_OFS_W+:PAGE_W]);
      slot_shift[alloc_ptr_q] <= start_lane;
      slot_tail[alloc_ptr_q]      <= (req_len[BEAT_OFS_W-1:0] == '0) ? FULL_BEAT
                                                                     : {1'b0, req_len[BEAT_OFS_W-1:0]};
      slot_flush[alloc_ptr_q] <= (start_lane != '0) && (mem_beats == out_beats);
    end
  end

  assign used_next = used_q + USED_W'(accept) - USED_W'(release_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q      <= '0;
      alloc_ptr_q <= '0;
      req_ready_q <= 1'b0;
    end else begin
      used_q      <= used_next;
      req_ready_q <= (used_next < USED_W'(SLOTS));
      if (accept) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  assign req_ready = req_ready_q;

  // ===========================================================================
  // Burst issue
  // ===========================================================================
  logic                          iss_valid_q;
  slot_t                         iss_slot_q;
  slot_t                         load_ptr_q;
  logic        [     USED_W-1:0] to_load_q;
  logic        [BEAT_ADDR_W-1:0] next_beat_q;
  xfer_beats_t                   beats_left_q;
  logic        [    BURST_W-1:0] burst_q;
  logic                          last_q;
  logic        [     FREE_W-1:0] free_q;

  logic                          iss_failed;
  logic                          beat_fail;
  logic                          iss_abandon;
  logic                          iss_end;
  logic                          load;
  xfer_beats_t                   beats_rest;
  logic        [    BURST_W-1:0] burst_next;
  logic                          drop_credit;
  logic                          buf_re;

  logic        [      SLOTS-1:0] slot_failed_q;
  logic        [      SLOTS-1:0] slot_issued_q;

  // A failed transfer issues no further burst
  assign iss_failed  = slot_failed_q[iss_slot_q];
  assign iss_abandon = iss_valid_q && iss_failed;
  assign iss_end     = (issue_grant && last_q) || iss_abandon;
  assign load        = (to_load_q != '0) && (!iss_valid_q || iss_end);
  assign beats_rest  = beats_left_q - XFER_W'(burst_q);
  assign burst_next  = dma_burst_length(beats_rest, next_beat_q[PAGE_W-1:0] + PAGE_W'(burst_q));

  // A burst is requested only when the whole of it fits in the buffer. An
  // error beat holds the request for one cycle, because the failure reaches
  // slot_failed_q only in the next cycle.
  assign beat_fail   = beat_valid && beat_resp[1];
  assign issue_valid = iss_valid_q && !iss_failed && !beat_fail && (free_q >= FREE_W'(burst_q));
  assign issue_addr  = {next_beat_q, {BEAT_OFS_W{1'b0}}};
  assign issue_len   = AXI_LEN_W'(burst_q - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
      iss_slot_q  <= '0;
      load_ptr_q  <= '0;
      to_load_q   <= '0;
    end else begin
      to_load_q <= to_load_q + USED_W'(accept) - USED_W'(load);
      if (load) begin
        iss_valid_q <= 1'b1;
        iss_slot_q  <= load_ptr_q;
        load_ptr_q  <= load_ptr_q + 1'b1;
      end else if (iss_end) begin
        iss_valid_q <= 1'b0;
      end
    end
  end

  // The next burst length is ready in the cycle after a grant
  always_ff @(posedge clk) begin
    if (load) begin
      next_beat_q  <= slot_beat_addr[load_ptr_q];
      beats_left_q <= slot_mem_beats[load_ptr_q];
      burst_q      <= slot_first[load_ptr_q];
      last_q       <= (slot_mem_beats[load_ptr_q] == XFER_W'(slot_first[load_ptr_q]));
    end else if (issue_grant) begin
      next_beat_q  <= next_beat_q + BEAT_ADDR_W'(burst_q);
      beats_left_q <= beats_rest;
      burst_q      <= burst_next;
      last_q       <= (beats_rest == XFER_W'(burst_next));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= FREE_W'(BUF_BEATS);
    end else begin
      free_q <= free_q - (issue_grant ? FREE_W'(burst_q) : '0)
              + FREE_W'(drop_credit) + FREE_W'(buf_re);
    end
  end

  // ===========================================================================
  // Burst tags and lookup stage
  // ===========================================================================
  // Data of one ID returns in order, so the oldest open burst owns each beat.
  slot_t              tag_slot;
  logic               tag_empty;
  // Occupancy is bounded by the open-burst limit and checked on the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [OPEN_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               beat_failed;
  logic               beat_bad;
  logic               beat_mark;

  ptd_dma_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(MAX_BURSTS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_grant),
      .push_data(iss_slot_q),
      .pop      (beat_valid && beat_last),
      .head     (tag_slot),
      .empty    (tag_empty),
      .count    (tag_count)
  );

  // Beats after the first error of a transfer are dropped here
  assign beat_failed = slot_failed_q[tag_slot];
  assign beat_bad    = beat_resp[1];
  assign beat_keep   = !beat_failed && !beat_bad;
  assign beat_mark   = beat_bad && !beat_failed;
  assign beat_shift  = slot_shift[tag_slot];
  assign drop_credit = beat_valid && !beat_keep;

  // ===========================================================================
  // Per-slot status
  // ===========================================================================
  // The beat's slot, last flag and mark follow it to the store stage, where
  // rows, failures and drained bursts are counted in buffer order.
  logic                     mid_valid_q;
  slot_t                    mid_slot_q;
  logic                     mid_last_q;
  logic                     mid_mark_q;
  logic                     mid_keep_q;
  logic                     end_valid_q;
  slot_t                    end_slot_q;
  logic                     end_last_q;
  logic                     end_mark_q;
  logic                     end_keep_q;

  logic        [       1:0] slot_resp_q      [SLOTS];
  logic        [ SLOTS-1:0] slot_fail_seen_q;
  xfer_beats_t              slot_rows_q      [SLOTS];
  logic        [OPEN_W-1:0] slot_open_q      [SLOTS];
  slot_t                    out_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      end_valid_q <= 1'b0;
    end else begin
      mid_valid_q <= beat_valid;
      end_valid_q <= mid_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    mid_slot_q <= tag_slot;
    mid_last_q <= beat_last;
    mid_mark_q <= beat_mark;
    mid_keep_q <= beat_keep;
    end_slot_q <= mid_slot_q;
    end_last_q <= mid_last_q;
    end_mark_q <= mid_mark_q;
    end_keep_q <= mid_keep_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_failed_q    <= '0;
      slot_issued_q    <= '0;
      slot_fail_seen_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_resp_q[s] <= RESP_OKAY;
        slot_rows_q[s] <= '0;
        slot_open_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (accept && alloc_ptr_q == slot_t'(s)) begin
          slot_failed_q[s]    <= 1'b0;
          slot_issued_q[s]    <= 1'b0;
          slot_fail_seen_q[s] <= 1'b0;
          slot_resp_q[s]      <= RESP_OKAY;
          slot_rows_q[s]      <= '0;
        end else begin
          if (beat_valid && beat_mark && tag_slot == slot_t'(s)) begin
            slot_failed_q[s] <= 1'b1;
            slot_resp_q[s]   <= beat_resp;
          end
          if (iss_valid_q && iss_end && iss_slot_q == slot_t'(s)) begin
            slot_issued_q[s] <= 1'b1;
          end
          if (end_valid_q && end_mark_q && end_slot_q == slot_t'(s)) begin
            slot_fail_seen_q[s] <= 1'b1;
          end
          if (end_valid_q && end_keep_q && end_slot_q == slot_t'(s)) begin
            slot_rows_q[s] <= slot_rows_q[s] + 1'b1;
          end
        end
        slot_open_q[s] <= slot_open_q[s]
            + OPEN_W'(issue_grant && iss_slot_q == slot_t'(s))
            - OPEN_W'(end_valid_q && end_last_q && end_slot_q == slot_t'(s));
      end
    end
  end

  // ===========================================================================
  // Receive buffer
  // ===========================================================================
  // Each row holds one rotated memory beat, so rows match credits exactly.
  logic               buf_we;
  beat_t              buf_rdata;
  logic  [ PTR_W-1:0] wr_ptr_q;
  logic  [ PTR_W-1:0] rd_ptr_q;
  logic  [FREE_W-1:0] fill_q;

  assign buf_we = store_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else begin
      if (buf_we) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (buf_re) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      fill_q <= fill_q + FREE_W'(buf_we) - FREE_W'(buf_re);
    end
  end

  ptd_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_buf (
      .clk  (clk),
      .we   (buf_we),
      .waddr(wr_ptr_q),
      .wdata(store_data),
      .re   (buf_re),
      .raddr(rd_ptr_q),
      .rdata(buf_rdata)
  );

  // ===========================================================================
  // Client output
  // ===========================================================================
  // The oldest slot is served. Output beat k takes its low lanes from row k
  // and the rest from row k + 1. When the last output beat fits in the final
  // row alone, one flush step emits it after that row has been read.
  logic        [    STEP_W-1:0] out_count;
  logic                         out_empty;
  logic                         out_room;
  logic                         out_pop;
  out_entry_t                   out_push_data;
  out_entry_t                   out_head;

  xfer_beats_t                  rows_read_q;
  xfer_beats_t                  beats_sent_q;
  logic                         out_active;
  logic                         row_ready;
  logic                         out_shifted;
  logic                         out_final;
  logic                         send_row;
  logic                         send_flush;
  logic                         send_fail;
  logic                         emit;

  logic                         step_valid_q;
  logic                         step_read_q;
  logic                         step_emit_q;
  logic                         step_fail_q;
  logic                         step_last_q;
  logic        [  BEAT_OFS_W:0] step_bytes_q;
  logic        [BEAT_OFS_W-1:0] step_shift_q;
  logic        [           1:0] step_resp_q;

  beat_t                        held_q;
  beat_t                        prev_mask;
  beat_t                        next_row;

  // Reads are issued only into free output slots, so the RAM never stalls
  assign out_room = ({1'b0, out_count} + (STEP_W + 1)'(step_valid_q)) < (STEP_W + 1)'(OUT_DEPTH);
  assign out_active = (used_q != '0);
  assign row_ready = out_active && (rows_read_q != slot_rows_q[out_ptr_q]);
  assign out_shifted = (slot_shift[out_ptr_q] != '0);
  assign out_final = (beats_sent_q + 1'b1 == slot_out_beats[out_ptr_q]);

  assign buf_re = row_ready && out_room;
  assign send_row = buf_re && !((rows_read_q == '0) && out_shifted);
  assign send_flush  = out_active && out_room && !row_ready && slot_flush[out_ptr_q]
                    && (rows_read_q == slot_mem_beats[out_ptr_q]);

  // The error beat waits until every burst of the transfer has drained
  assign send_fail   = out_active && out_room && !row_ready && slot_fail_seen_q[out_ptr_q]
                    && slot_issued_q[out_ptr_q] && (slot_open_q[out_ptr_q] == '0);

  assign emit = send_row || send_flush || send_fail;
  assign release_slot = send_fail || ((send_row || send_flush) && out_final);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_ptr_q    <= '0;
      rows_read_q  <= '0;
      beats_sent_q <= '0;
      step_valid_q <= 1'b0;
      step_read_q  <= 1'b0;
      step_emit_q  <= 1'b0;
      step_fail_q  <= 1'b0;
      step_last_q  <= 1'b0;
      step_bytes_q <= '0;
      step_shift_q <= '0;
      step_resp_q  <= RESP_OKAY;
    end else begin
      step_valid_q <= buf_re || send_flush || send_fail;
      step_read_q  <= buf_re;
      step_emit_q  <= emit;
      step_fail_q  <= send_fail;
      step_last_q  <= release_slot;
      step_bytes_q <= send_fail ? '0 : out_final ? slot_tail[out_ptr_q] : FULL_BEAT;
      step_shift_q <= slot_shift[out_ptr_q];
      step_resp_q  <= send_fail ? slot_resp_q[out_ptr_q] : RESP_OKAY;
      if (release_slot) begin
        out_ptr_q    <= out_ptr_q + 1'b1;
        rows_read_q  <= '0;
        beats_sent_q <= '0;
      end else begin
        rows_read_q  <= rows_read_q + XFER_W'(buf_re);
        beats_sent_q <= beats_sent_q + XFER_W'(emit);
      end
    end
  end

  // Output lane j comes from the older row when j + offset < 32
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      prev_mask[lane*8+:8] = {8{(step_shift_q != '0)
          && ((BEAT_OFS_W + 1)'(lane) + (BEAT_OFS_W + 1)'(step_shift_q)
              < (BEAT_OFS_W + 1)'(BEAT_BYTES))}};
    end
  end

  assign next_row = step_read_q ? buf_rdata : held_q;

  always_ff @(posedge clk) begin
    if (step_valid_q && step_read_q) begin
      held_q <= buf_rdata;
    end
  end

  assign out_push_data = '{
          data: (held_q & prev_mask) | (next_row & ~prev_mask),
          bytes: step_bytes_q,
          last: step_last_q,
          err: step_fail_q,
          resp: step_resp_q
      };

  ptd_dma_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (step_valid_q && step_emit_q),
      .push_data(out_push_data),
      .pop      (out_pop),
      .head     (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign data_valid = !out_empty;
  assign data       = out_head.data;
  assign data_bytes = out_head.bytes;
  assign data_last  = out_head.last;
  assign data_err   = out_head.err;
  assign data_resp  = out_head.resp;
  assign out_pop    = data_valid && data_ready;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (SLOTS < 2 || !is_pow2(SLOTS)) begin : g_slots_check
    $error("SLOTS must be a power of two, at least 2");
  end
  if (BUF_BEATS < 2 || !is_pow2(BUF_BEATS)) begin : g_buffer_check
    $error("BUF_BEATS must be a power of two, at least 2");
  end

endmodule
