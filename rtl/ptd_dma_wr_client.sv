// =============================================================================
// ptd_dma_wr_client.sv : one DMA write client with its send buffer
// =============================================================================

module ptd_dma_wr_client
  import ptd_pkg::*;
#(
    parameter int unsigned BUF_BEATS  = 64,
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned MAX_BURSTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Client request
    input  logic     req_valid,
    output logic     req_ready,
    input  addr_t    req_addr,
    input  dma_len_t req_len,

    // Client data, taken in request order once the request is accepted and
    // up to data_last even after a failure
    input  logic  data_valid,
    output logic  data_ready,
    input  beat_t data,
    // The beat count ends each transfer, and the bound checker compares
    // data_last against it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  data_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // Client response
    output logic       rsp_valid,
    input  logic       rsp_ready,
    output logic       rsp_err,
    output logic [1:0] rsp_resp,

    // Burst request to the arbiter, with the geometry of its transfer
    output logic                   issue_valid,
    output addr_t                  issue_addr,
    output logic  [ AXI_LEN_W-1:0] issue_len,
    output logic                   issue_first,
    output logic                   issue_last,
    output logic  [BEAT_OFS_W-1:0] issue_shift,
    output logic  [BEAT_OFS_W-1:0] issue_end_lane,
    output logic                   issue_extra,
    input  logic                   issue_grant,
    input  logic                   issue_queued,

    // Write response of one of this client's bursts, or the close of one
    // dropped unwritten from the AW queue
    input logic       resp_valid,
    input logic [1:0] resp_code,
    input logic       resp_unwritten,

    // Stop after a failed response, ending every transfer not yet issued
    input  logic flush,
    output logic busy,

    // Buffer read port for the W engine
    input  logic  buf_re,
    output beat_t buf_rdata
);

  localparam int unsigned XFER_W = DMA_XFER_W;
  localparam int unsigned BURST_W = DMA_BURST_W;
  localparam int unsigned FILL_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned USED_W = $clog2(SLOTS + 1);

  typedef logic [XFER_W-1:0] xfer_beats_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ===========================================================================
  // Transfer slots and burst issue
  // ===========================================================================
  // A slot is written at accept and freed by the client's response handshake.
  logic                         accept;
  slot_t                        alloc_slot;
  logic                         rsp_done;
  logic        [    USED_W-1:0] used;

  logic        [    XFER_W-1:0] slot_in_beats [SLOTS];
  logic        [BEAT_OFS_W-1:0] slot_shift    [SLOTS];
  logic                         slot_extra    [SLOTS];
  logic        [     SLOTS-1:0] slot_failed;
  logic        [           1:0] slot_resp     [SLOTS];
  logic        [    XFER_W-1:0] slot_rows     [SLOTS];
  logic        [     SLOTS-1:0] slot_issued;
  logic        [     SLOTS-1:0] slot_idle;
  logic        [BEAT_OFS_W-1:0] slot_end_lane [SLOTS];
  logic        [     SLOTS-1:0] slot_taken_q;

  logic                         issue_room;
  logic                         issue_request;
  logic                         issue_hold;
  logic        [   BURST_W-1:0] issue_beats;
  logic                         issue_active;
  slot_t                        issue_slot;
  logic                         issue_failed;
  logic                         issue_load;
  slot_t                        resp_slot;
  logic                         tag_empty;
  logic                         resp_fail;
  logic        [           1:0] fail_code;

  xfer_beats_t                  beats_sent_q;
  xfer_beats_t                  iss_rows;
  xfer_beats_t                  avail;
  logic                         skip;
  xfer_beats_t                  skip_rows;

  logic                         take_end;
  slot_t                        in_slot_q;
  logic                         buf_we;
  slot_t                        wr_slot_q;

  assign rsp_done  = rsp_valid && rsp_ready;
  assign resp_fail = resp_valid && (resp_code[1] || resp_unwritten);
  assign fail_code = resp_unwritten ? RESP_OKAY : resp_code;
  assign busy      = used != '0;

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
      .release_slot     (rsp_done),
      .used             (used),
      .slot_client_beats(slot_in_beats),
      .slot_shift       (slot_shift),
      .slot_extra       (slot_extra),
      .slot_failed      (slot_failed),
      .slot_resp        (slot_resp),
      .slot_rows        (slot_rows),
      .slot_issued      (slot_issued),
      .slot_idle        (slot_idle),
      .issue_room       (issue_room),
      .issue_stop       (skip),
      .flush            (flush),
      .issue_valid      (issue_request),
      .issue_addr       (issue_addr),
      .issue_len        (issue_len),
      .issue_beats      (issue_beats),
      .issue_last       (issue_last),
      .issue_grant      (issue_grant),
      .issue_active     (issue_active),
      .issue_slot       (issue_slot),
      .issue_failed     (issue_failed),
      .issue_load       (issue_load),
      .tag_pop          (resp_valid),
      .tag_slot         (resp_slot),
      .tag_empty        (tag_empty),
      .fail_valid       (resp_fail),
      .fail_resp        (fail_code),
      .close_valid      (resp_valid),
      .close_slot       (resp_slot),
      .row_valid        (buf_we),
      .row_slot         (wr_slot_q)
  );

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_end_lane[alloc_slot] <= req_addr[BEAT_OFS_W-1:0] + req_len[BEAT_OFS_W-1:0] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_taken_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (accept && alloc_slot == slot_t'(s)) begin
          slot_taken_q[s] <= 1'b0;
        end else if (take_end && in_slot_q == slot_t'(s)) begin
          slot_taken_q[s] <= 1'b1;
        end
      end
    end
  end

  // Memory beat m is ready once client beat m is buffered, and the extra
  // final memory beat once the last client beat is.
  assign iss_rows = slot_rows[issue_slot];
  assign avail = iss_rows + xfer_beats_t'(slot_extra[issue_slot]
              && (iss_rows == slot_in_beats[issue_slot]));

  // A failed transfer issues no further burst. Its buffered rows sit between
  // its sent rows and those of the next transfer, and rows are freed in ring
  // order, so they are skipped only once no burst of the client is open. A
  // transfer ended by a stop can have earlier bursts still reading rows.
  assign skip = issue_active && issue_failed && slot_taken_q[issue_slot] && tag_empty;
  assign skip_rows = iss_rows - beats_sent_q;

  // A failed transfer whose last burst was still in the AW queue at its error
  // must have every burst back before a later transfer starts. So the first
  // burst of a transfer waits until the client has nothing in the AW queue,
  // and every burst waits while a failed transfer has bursts open.
  assign issue_hold = (issue_first && issue_queued) || |(slot_failed & ~slot_idle);
  assign issue_valid = issue_request && !issue_hold;

  // A burst is requested only when all of its data is buffered
  assign issue_room = (avail >= beats_sent_q + XFER_W'(issue_beats));
  assign issue_first = (beats_sent_q == '0);
  assign issue_shift = slot_shift[issue_slot];
  assign issue_end_lane = slot_end_lane[issue_slot];
  assign issue_extra = slot_extra[issue_slot];

  always_ff @(posedge clk) begin
    if (issue_load) begin
      beats_sent_q <= '0;
    end else if (issue_grant) begin
      beats_sent_q <= beats_sent_q + XFER_W'(issue_beats);
    end
  end

  // ===========================================================================
  // Client data intake
  // ===========================================================================
  // Beats go to the oldest slot whose data is not complete. A slot that has
  // failed still takes its beats and drops them.
  logic                     take;
  xfer_beats_t              in_count_q;
  logic        [USED_W-1:0] in_open_q;
  logic        [USED_W-1:0] in_open_next;
  slot_t                    in_slot_next;
  logic                     in_failed_next;
  logic                     data_ready_q;

  logic                     wr_valid_q;
  beat_t                    wr_data_q;
  logic        [FILL_W-1:0] fill_q;
  logic        [FILL_W-1:0] fill_next;
  logic        [ PTR_W-1:0] wr_ptr_q;
  logic        [ PTR_W-1:0] rd_ptr_q;

  assign take = data_valid && data_ready;
  assign take_end = take && (in_count_q + 1'b1 == slot_in_beats[in_slot_q]);
  assign in_open_next = in_open_q + USED_W'(accept) - USED_W'(take_end);
  assign in_slot_next = in_slot_q + slot_t'(take_end);

  // The next slot to take data may fail in this cycle. A slot accepted in
  // this cycle still shows the failure of its previous transfer.
  assign in_failed_next = !(accept && alloc_slot == in_slot_next)
                       && (slot_failed[in_slot_next] || (resp_fail && resp_slot == in_slot_next));

  assign buf_we = wr_valid_q && !slot_failed[wr_slot_q];
  assign fill_next = fill_q + FILL_W'(buf_we) - FILL_W'(buf_re) - (skip ? FILL_W'(skip_rows) : '0);

  // Ready is registered and exact, so the last free row can be filled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_slot_q    <= '0;
      in_count_q   <= '0;
      in_open_q    <= '0;
      data_ready_q <= 1'b0;
      wr_valid_q   <= 1'b0;
    end else begin
      in_open_q <= in_open_next;
      data_ready_q <= (in_open_next != '0)
                   && (in_failed_next || ({1'b0, fill_next} + (FILL_W + 1)'(take))
                                          < (FILL_W + 1)'(BUF_BEATS));
      wr_valid_q <= take;
      if (take_end) begin
        in_slot_q  <= in_slot_next;
        in_count_q <= '0;
      end else if (take) begin
        in_count_q <= in_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      wr_slot_q <= in_slot_q;
      wr_data_q <= data;
    end
  end

  assign data_ready = data_ready_q;

  // ===========================================================================
  // Send buffer
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else begin
      if (buf_we) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (skip) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(skip_rows);
      end else if (buf_re) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      fill_q <= fill_next;
    end
  end

  ptd_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_buf (
      .clk  (clk),
      .we   (buf_we),
      .waddr(wr_ptr_q),
      .wdata(wr_data_q),
      .re   (buf_re),
      .raddr(rd_ptr_q),
      .rdata(buf_rdata)
  );

  // ===========================================================================
  // Client responses
  // ===========================================================================
  // The oldest slot answers once its data is in and every burst is back
  slot_t       rsp_ptr_q;
  logic        rsp_valid_q;
  logic        rsp_err_q;
  logic  [1:0] rsp_resp_q;
  logic        finish;

  assign finish = (used != '0) && !rsp_valid_q && slot_taken_q[rsp_ptr_q]
               && slot_issued[rsp_ptr_q] && slot_idle[rsp_ptr_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_ptr_q   <= '0;
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_resp_q  <= RESP_OKAY;
    end else begin
      if (finish) begin
        rsp_valid_q <= 1'b1;
        rsp_err_q   <= slot_failed[rsp_ptr_q];
        rsp_resp_q  <= slot_resp[rsp_ptr_q];
      end else if (rsp_done) begin
        rsp_valid_q <= 1'b0;
        rsp_ptr_q   <= rsp_ptr_q + 1'b1;
      end
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_err   = rsp_err_q;
  assign rsp_resp  = rsp_resp_q;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (BUF_BEATS < 2 || !is_pow2(BUF_BEATS)) begin : g_buffer_check
    $error("BUF_BEATS must be a power of two, at least 2");
  end

endmodule
