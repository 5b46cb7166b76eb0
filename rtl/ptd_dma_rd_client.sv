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

  localparam int unsigned XFER_W = DMA_XFER_W;
  localparam int unsigned BURST_W = DMA_BURST_W;
  localparam int unsigned FREE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned USED_W = $clog2(SLOTS + 1);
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
  // Transfer slots and burst issue
  // ===========================================================================
  // A slot is written at accept and freed when the output side has pushed
  // the transfer's last or error beat.
  logic                   accept;
  slot_t                  alloc_slot;
  logic                   release_slot;
  logic  [    USED_W-1:0] used;

  logic  [    XFER_W-1:0] slot_out_beats[SLOTS];
  logic  [BEAT_OFS_W-1:0] slot_shift    [SLOTS];
  logic                   slot_extra    [SLOTS];
  logic  [     SLOTS-1:0] slot_failed;
  logic  [           1:0] slot_resp     [SLOTS];
  logic  [    XFER_W-1:0] slot_rows     [SLOTS];
  logic  [     SLOTS-1:0] slot_issued;
  logic  [     SLOTS-1:0] slot_idle;
  logic  [  BEAT_OFS_W:0] slot_tail     [SLOTS];

  logic                   issue_room;
  logic                   issue_stop;
  logic  [   BURST_W-1:0] issue_beats;
  logic                   issue_active;
  logic                   issue_failed;
  slot_t                  tag_slot;
  logic                   tag_empty;
  logic                   beat_fail;

  // The write client alone needs these
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                  issue_slot;
  logic                   issue_last;
  logic                   issue_load;
  /* verilator lint_on UNUSEDSIGNAL */

  logic  [    FREE_W-1:0] free_q;

  // Both credit counts are formed ahead of the late grant, which only selects
  (* keep *)
  logic  [    FREE_W-1:0] free_keep;
  (* keep *)
  logic  [    FREE_W-1:0] free_take;
  logic                   drop_credit;
  logic                   buf_re;

  logic                   end_valid_q;
  slot_t                  end_slot_q;
  logic                   end_last_q;
  logic                   end_mark_q;
  logic                   end_keep_q;

  // A burst is requested only when the whole of it fits in the buffer
  assign beat_fail  = beat_valid && beat_resp[1];
  assign issue_room = (free_q >= FREE_W'(issue_beats));
  assign issue_stop = issue_active && issue_failed;

  ptd_dma_burst_gen #(
      .SLOTS     (SLOTS),
      .MAX_BURSTS(MAX_BURSTS)
  ) u_burst (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req_addr         (req_addr),
      .req_len          (req_len),
      .accept           (accept),
      .alloc_slot       (alloc_slot),
      .release_slot     (release_slot),
      .used             (used),
      .slot_client_beats(slot_out_beats),
      .slot_shift       (slot_shift),
      .slot_extra       (slot_extra),
      .slot_failed      (slot_failed),
      .slot_resp        (slot_resp),
      .slot_rows        (slot_rows),
      .slot_issued      (slot_issued),
      .slot_idle        (slot_idle),
      .issue_room       (issue_room),
      .issue_stop       (issue_stop),
      .flush            (1'b0),
      .issue_valid      (issue_valid),
      .issue_addr       (issue_addr),
      .issue_len        (issue_len),
      .issue_beats      (issue_beats),
      .issue_last       (issue_last),
      .issue_grant      (issue_grant),
      .issue_active     (issue_active),
      .issue_slot       (issue_slot),
      .issue_failed     (issue_failed),
      .issue_load       (issue_load),
      .tag_pop          (beat_valid && beat_last),
      .tag_slot         (tag_slot),
      .tag_empty        (tag_empty),
      .fail_valid       (beat_fail),
      .fail_resp        (beat_resp),
      .close_valid      (end_valid_q && end_last_q),
      .close_slot       (end_slot_q),
      .row_valid        (end_valid_q && end_keep_q),
      .row_slot         (end_slot_q)
  );

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_tail[alloc_slot] <= (req_len[BEAT_OFS_W-1:0] == '0) ? FULL_BEAT
                                                               : {1'b0, req_len[BEAT_OFS_W-1:0]};
    end
  end

  // Buffer credits
  assign free_keep = free_q + FREE_W'(drop_credit) + FREE_W'(buf_re);
  assign free_take = free_keep - FREE_W'(issue_beats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= FREE_W'(BUF_BEATS);
    end else begin
      free_q <= issue_grant ? free_take : free_keep;
    end
  end

  // ===========================================================================
  // Lookup stage
  // ===========================================================================
  // Beats after the first error of a transfer are dropped here
  logic beat_failed;
  logic beat_bad;
  logic beat_mark;

  assign beat_failed = slot_failed[tag_slot];
  assign beat_bad    = beat_resp[1];
  assign beat_keep   = !beat_failed && !beat_bad;
  assign beat_mark   = beat_bad && !beat_failed;
  assign beat_shift  = slot_shift[tag_slot];
  assign drop_credit = beat_valid && !beat_keep;

  // ===========================================================================
  // Store-stage status
  // ===========================================================================
  // The beat's slot, last flag and mark follow it to the store stage, where
  // rows, failures and drained bursts are counted in buffer order.
  logic              mid_valid_q;
  slot_t             mid_slot_q;
  logic              mid_last_q;
  logic              mid_mark_q;
  logic              mid_keep_q;
  logic  [SLOTS-1:0] slot_fail_seen_q;
  slot_t             out_ptr_q;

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
      slot_fail_seen_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (accept && alloc_slot == slot_t'(s)) begin
          slot_fail_seen_q[s] <= 1'b0;
        end else if (end_valid_q && end_mark_q && end_slot_q == slot_t'(s)) begin
          slot_fail_seen_q[s] <= 1'b1;
        end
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
  assign out_active = (used != '0);
  assign row_ready = out_active && (rows_read_q != slot_rows[out_ptr_q]);
  assign out_shifted = (slot_shift[out_ptr_q] != '0);
  assign out_final = (beats_sent_q + 1'b1 == slot_out_beats[out_ptr_q]);

  assign buf_re = row_ready && out_room;
  assign send_row = buf_re && !((rows_read_q == '0) && out_shifted);
  assign send_flush = out_active && out_room && !row_ready && out_shifted && !slot_extra[out_ptr_q]
                   && (rows_read_q == slot_out_beats[out_ptr_q]);

  // The error beat waits until every burst of the transfer has drained
  assign send_fail = out_active && out_room && !row_ready && slot_fail_seen_q[out_ptr_q]
                  && slot_issued[out_ptr_q] && slot_idle[out_ptr_q];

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
      step_resp_q  <= send_fail ? slot_resp[out_ptr_q] : RESP_OKAY;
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
  if (BUF_BEATS < 2 || !is_pow2(BUF_BEATS)) begin : g_buffer_check
    $error("BUF_BEATS must be a power of two, at least 2");
  end

endmodule
