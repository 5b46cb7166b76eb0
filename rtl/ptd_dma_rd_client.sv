// =============================================================================
// ptd_dma_rd_client.sv : one DMA read client with its receive buffer
// =============================================================================

module ptd_dma_rd_client
  import ptd_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 32,
    parameter int unsigned OUT_DEPTH = 3,
    parameter int unsigned OPEN_W    = 4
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
    output logic                  beat_mark,
    output logic [BEAT_OFS_W-1:0] beat_shift,

    // Rotated beat in the store stage
    input logic  store_valid,
    input beat_t store_data,
    input logic  store_mark
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;
  localparam int unsigned XFER_W = DMA_LEN_W - BEAT_OFS_W + 1;
  localparam int unsigned SPAN_W = DMA_LEN_W + 1;
  localparam int unsigned BURST_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned BLOCK_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned FREE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned SLOT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_ROW = PTR_W'(BUF_BEATS - 1);
  localparam logic [BEAT_OFS_W:0] FULL_BEAT = (BEAT_OFS_W + 1)'(BEAT_BYTES);

  typedef logic [XFER_W-1:0] xfer_beats_t;

  typedef struct packed {
    beat_t               data;
    logic [BEAT_OFS_W:0] bytes;
    logic                last;
    logic                err;
    logic [1:0]          resp;
  } out_entry_t;

  // ===========================================================================
  // Transfer set-up
  // ===========================================================================
  logic                         accept;
  logic                         finish;
  logic                         busy_q;
  logic                         req_ready_q;

  logic        [BEAT_OFS_W-1:0] start_lane;
  xfer_beats_t                  mem_beats;
  xfer_beats_t                  out_beats;
  logic        [BEAT_BYTES-1:0] from_prev;
  logic        [  BEAT_OFS_W:0] tail_bytes;

  // Memory beats span the start offset, client beats do not
  assign accept = req_valid && req_ready_q;
  assign start_lane = req_addr[BEAT_OFS_W-1:0];
  assign mem_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(start_lane) + SPAN_W'(BEAT_BYTES - 1))
                             >> BEAT_OFS_W);
  assign out_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(BEAT_BYTES - 1)) >> BEAT_OFS_W);

  assign tail_bytes = (req_len[BEAT_OFS_W-1:0] == '0) ? FULL_BEAT : {1'b0, req_len[BEAT_OFS_W-1:0]};

  // Output lane j comes from the older memory beat when j + offset < 32
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      from_prev[lane] = (start_lane != '0)
                     && ((BEAT_OFS_W + 1)'(lane) + (BEAT_OFS_W + 1)'(start_lane)
                         < (BEAT_OFS_W + 1)'(BEAT_BYTES));
    end
  end

  logic [BEAT_OFS_W-1:0] shift_q;
  logic                  flush_q;
  logic [BEAT_BYTES-1:0] from_prev_q;
  logic [  BEAT_OFS_W:0] tail_bytes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      req_ready_q  <= 1'b0;
      shift_q      <= '0;
      flush_q      <= 1'b0;
      from_prev_q  <= '0;
      tail_bytes_q <= '0;
    end else begin
      busy_q      <= accept || (busy_q && !finish);
      req_ready_q <= !(accept || (busy_q && !finish));
      if (accept) begin
        shift_q      <= start_lane;
        flush_q      <= (start_lane != '0) && (mem_beats == out_beats);
        from_prev_q  <= from_prev;
        tail_bytes_q <= tail_bytes;
      end
    end
  end

  assign req_ready = req_ready_q;

  // ===========================================================================
  // Burst issue
  // ===========================================================================
  logic        [BEAT_ADDR_W-1:0] next_beat_q;
  xfer_beats_t                   beats_left_q;
  logic        [    BURST_W-1:0] burst_q;
  logic                          more_q;
  logic                          fresh_q;
  logic        [     FREE_W-1:0] free_q;
  logic                          err_q;

  logic        [    BURST_W-1:0] block_room;
  logic        [    BURST_W-1:0] burst_next;
  logic                          lookup_credit;
  logic                          buf_re;

  // Bursts stop at 1 KiB boundaries, which also keeps them inside 4 KiB
  assign block_room = BURST_W'(AXI_MAX_BEATS) - BURST_W'(next_beat_q[BLOCK_W-1:0]);
  assign burst_next = (beats_left_q < XFER_W'(block_room)) ? BURST_W'(beats_left_q) : block_room;

  // The burst size is registered, so a client waits one cycle after each change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
      more_q  <= 1'b0;
      burst_q <= '0;
    end else begin
      fresh_q <= !(accept || issue_grant);
      more_q  <= (beats_left_q != '0);
      burst_q <= burst_next;
    end
  end

  // A burst is requested only when the whole of it fits in the buffer
  assign issue_valid = busy_q && fresh_q && more_q && !err_q && (free_q >= FREE_W'(burst_q));
  assign issue_addr  = {next_beat_q, {BEAT_OFS_W{1'b0}}};
  assign issue_len   = AXI_LEN_W'(burst_q - 1'b1);

  always_ff @(posedge clk) begin
    if (accept) begin
      next_beat_q <= req_addr[ADDR_W-1:BEAT_OFS_W];
    end else if (issue_grant) begin
      next_beat_q <= {next_beat_q[BEAT_ADDR_W-1:BLOCK_W] + 1'b1, {BLOCK_W{1'b0}}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      free_q       <= FREE_W'(BUF_BEATS);
    end else begin
      if (accept) begin
        beats_left_q <= mem_beats;
      end else if (issue_grant) begin
        beats_left_q <= beats_left_q - XFER_W'(burst_q);
      end
      free_q <= free_q - (issue_grant ? FREE_W'(burst_q) : '0)
              + FREE_W'(lookup_credit) + FREE_W'(buf_re);
    end
  end

  // ===========================================================================
  // Lookup stage
  // ===========================================================================
  logic [       1:0] err_resp_q;
  logic [OPEN_W-1:0] open_q;
  logic              beat_bad;
  logic              beat_drop;

  // Beats after the first error of a transfer are dropped here
  assign beat_bad      = beat_resp[1];
  assign beat_drop     = err_q || beat_bad;
  assign beat_keep     = !beat_drop;
  assign beat_mark     = beat_bad && !err_q;
  assign beat_shift    = shift_q;
  assign lookup_credit = beat_valid && beat_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q      <= 1'b0;
      err_resp_q <= RESP_OKAY;
      open_q     <= '0;
    end else begin
      if (accept) begin
        err_q      <= 1'b0;
        err_resp_q <= RESP_OKAY;
      end else if (beat_valid && beat_mark) begin
        err_q      <= 1'b1;
        err_resp_q <= beat_resp;
      end
      open_q <= open_q + OPEN_W'(issue_grant) - OPEN_W'(beat_valid && beat_last);
    end
  end

  // ===========================================================================
  // Receive buffer
  // ===========================================================================
  // Each row holds one rotated memory beat, so rows match credits exactly.
  logic               err_seen_q;
  logic               buf_we;
  beat_t              buf_rdata;
  logic  [ PTR_W-1:0] wr_ptr_q;
  logic  [ PTR_W-1:0] rd_ptr_q;
  logic  [FREE_W-1:0] fill_q;

  assign buf_we = store_valid && !store_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_seen_q <= 1'b0;
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      fill_q     <= '0;
    end else begin
      if (accept) begin
        err_seen_q <= 1'b0;
      end else if (store_valid && store_mark) begin
        err_seen_q <= 1'b1;
      end
      if (buf_we) begin
        wr_ptr_q <= (wr_ptr_q == LAST_ROW) ? '0 : wr_ptr_q + 1'b1;
      end
      if (buf_re) begin
        rd_ptr_q <= (rd_ptr_q == LAST_ROW) ? '0 : rd_ptr_q + 1'b1;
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
  // Output beat k takes its low lanes from memory row k and the rest from
  // row k + 1. When the last output beat fits in the final row alone, one
  // flush step emits it after that row has been read.
  logic        [  SLOT_W-1:0] out_count;
  logic                       out_empty;
  logic                       out_room;
  logic                       out_pop;
  out_entry_t                 out_push_data;
  out_entry_t                 out_head;

  xfer_beats_t                rows_left_q;
  xfer_beats_t                out_left_q;
  logic                       first_row_q;
  logic                       flushed_q;
  logic                       fail_sent_q;
  logic                       send_flush;
  logic                       send_fail;
  logic                       emit;

  logic                       step_valid_q;
  logic                       step_read_q;
  logic                       step_emit_q;
  logic                       step_fail_q;
  logic                       step_last_q;
  logic        [BEAT_OFS_W:0] step_bytes_q;

  beat_t                      held_q;
  beat_t                      prev_mask;
  beat_t                      next_row;

  // Reads are issued only into free output slots, so the RAM never stalls
  assign out_room = ({1'b0, out_count} + (SLOT_W + 1)'(step_valid_q)) < (SLOT_W + 1)'(OUT_DEPTH);
  assign buf_re = (fill_q != '0) && out_room;
  assign send_flush = busy_q && flush_q && !flushed_q && (rows_left_q == '0) && out_room;

  // The error beat waits until every burst of the transfer has drained
  assign send_fail = busy_q && err_seen_q && !fail_sent_q && (fill_q == '0)
                  && (open_q == '0) && out_room;

  // The first row of an unaligned transfer only loads the held beat
  assign emit = (buf_re && !(first_row_q && (shift_q != '0))) || send_flush || send_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      step_read_q <= 1'b0;
      step_emit_q <= 1'b0;
      step_fail_q <= 1'b0;
      step_last_q <= 1'b0;
      step_bytes_q <= '0;
      rows_left_q <= '0;
      out_left_q <= '0;
      first_row_q <= 1'b0;
      flushed_q <= 1'b0;
      fail_sent_q <= 1'b0;
    end else begin
      step_valid_q <= buf_re || send_flush || send_fail;
      step_read_q  <= buf_re;
      step_emit_q  <= emit;
      step_fail_q  <= send_fail;
      step_last_q  <= send_fail || (out_left_q == XFER_W'(1));
      step_bytes_q <= send_fail ? '0 : (out_left_q == XFER_W'(1)) ? tail_bytes_q : FULL_BEAT;
      if (accept) begin
        rows_left_q <= mem_beats;
        out_left_q  <= out_beats;
        first_row_q <= 1'b1;
        flushed_q   <= 1'b0;
        fail_sent_q <= 1'b0;
      end else begin
        if (buf_re) begin
          rows_left_q <= rows_left_q - 1'b1;
          first_row_q <= 1'b0;
        end
        if (emit && !send_fail) begin
          out_left_q <= out_left_q - 1'b1;
        end
        if (send_flush) begin
          flushed_q <= 1'b1;
        end
        if (send_fail) begin
          fail_sent_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      prev_mask[lane*8+:8] = {8{from_prev_q[lane]}};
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
          resp: step_fail_q ? err_resp_q : RESP_OKAY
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
  assign finish     = out_pop && out_head.last;

endmodule
