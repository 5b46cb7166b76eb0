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

    // Write response of one of this client's bursts
    input logic       resp_valid,
    input logic [1:0] resp_code,

    // Buffer read port for the W engine
    input  logic  buf_re,
    output beat_t buf_rdata
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;
  localparam int unsigned XFER_W = DMA_XFER_W;
  localparam int unsigned SPAN_W = DMA_LEN_W + 1;
  localparam int unsigned BURST_W = DMA_BURST_W;
  localparam int unsigned PAGE_W = DMA_PAGE_W;
  localparam int unsigned FILL_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned USED_W = $clog2(SLOTS + 1);
  localparam int unsigned OPEN_W = $clog2(MAX_BURSTS + 1);

  typedef logic [XFER_W-1:0] xfer_beats_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ===========================================================================
  // Transfer table
  // ===========================================================================
  // A slot is written at accept and freed by the client's response handshake.
  logic                          accept;
  logic                          rsp_done;
  logic                          req_ready_q;
  logic        [     USED_W-1:0] used_q;
  logic        [     USED_W-1:0] used_next;
  slot_t                         alloc_ptr_q;

  logic        [ BEAT_OFS_W-1:0] start_lane;
  xfer_beats_t                   mem_beats;
  xfer_beats_t                   in_beats;

  logic        [BEAT_ADDR_W-1:0] slot_beat_addr[SLOTS];
  xfer_beats_t                   slot_mem_beats[SLOTS];
  xfer_beats_t                   slot_in_beats [SLOTS];
  logic        [    BURST_W-1:0] slot_first    [SLOTS];
  logic        [ BEAT_OFS_W-1:0] slot_shift    [SLOTS];
  logic        [ BEAT_OFS_W-1:0] slot_end_lane [SLOTS];
  logic                          slot_extra    [SLOTS];

  assign accept = req_valid && req_ready_q;
  assign rsp_done = rsp_valid && rsp_ready;
  assign start_lane = req_addr[BEAT_OFS_W-1:0];
  assign mem_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(start_lane) + SPAN_W'(BEAT_BYTES - 1))
                             >> BEAT_OFS_W);
  assign in_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(BEAT_BYTES - 1)) >> BEAT_OFS_W);

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_beat_addr[alloc_ptr_q] <= req_addr[ADDR_W-1:BEAT_OFS_W];
      slot_mem_beats[alloc_ptr_q] <= mem_beats;
      slot_in_beats[alloc_ptr_q]  <= in_beats;
      slot_first[alloc_ptr_q]     <= dma_burst_length(mem_beats, req_addr[BEAT_OFS_W+:PAGE_W]);
      slot_shift[alloc_ptr_q]     <= start_lane;
      slot_end_lane[alloc_ptr_q]  <= start_lane + req_len[BEAT_OFS_W-1:0] - 1'b1;
      slot_extra[alloc_ptr_q]     <= (mem_beats != in_beats);
    end
  end

  assign used_next = used_q + USED_W'(accept) - USED_W'(rsp_done);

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
  // Per-slot status
  // ===========================================================================
  logic        [ SLOTS-1:0] slot_failed_q;
  logic        [ SLOTS-1:0] slot_taken_q;
  logic        [ SLOTS-1:0] slot_issued_q;
  logic        [       1:0] slot_resp_q    [SLOTS];
  xfer_beats_t              slot_rows_q    [SLOTS];
  logic        [OPEN_W-1:0] slot_open_q    [SLOTS];

  // ===========================================================================
  // Client data intake
  // ===========================================================================
  // Beats go to the oldest slot whose data is not complete. A slot that has
  // failed still takes its beats and drops them.
  logic                     take;
  logic                     take_end;
  slot_t                    in_slot_q;
  xfer_beats_t              in_count_q;
  logic        [USED_W-1:0] in_open_q;
  logic        [USED_W-1:0] in_open_next;
  slot_t                    in_slot_next;
  logic                     in_failed_next;
  logic                     data_ready_q;

  logic                     wr_valid_q;
  slot_t                    wr_slot_q;
  beat_t                    wr_data_q;
  logic                     buf_we;
  logic                     skip;
  xfer_beats_t              skip_rows;
  logic        [FILL_W-1:0] fill_q;
  logic        [FILL_W-1:0] fill_next;
  logic        [ PTR_W-1:0] wr_ptr_q;
  logic        [ PTR_W-1:0] rd_ptr_q;
  slot_t                    resp_slot;

  assign take = data_valid && data_ready;
  assign take_end = take && (in_count_q + 1'b1 == slot_in_beats[in_slot_q]);
  assign in_open_next = in_open_q + USED_W'(accept) - USED_W'(take_end);
  assign in_slot_next = in_slot_q + slot_t'(take_end);

  // The next slot to take data may fail in this cycle. A slot accepted in
  // this cycle still shows the failure of its previous transfer.
  assign in_failed_next = !(accept && alloc_ptr_q == in_slot_next)
                       && (slot_failed_q[in_slot_next]
                           || (resp_valid && resp_code[1] && resp_slot == in_slot_next));

  assign buf_we = wr_valid_q && !slot_failed_q[wr_slot_q];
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
  // Burst issue
  // ===========================================================================
  logic                          iss_valid_q;
  slot_t                         iss_slot_q;
  slot_t                         load_ptr_q;
  logic        [     USED_W-1:0] to_load_q;
  logic        [BEAT_ADDR_W-1:0] next_beat_q;
  xfer_beats_t                   beats_left_q;
  xfer_beats_t                   beats_sent_q;
  logic        [    BURST_W-1:0] burst_q;
  logic                          last_q;

  logic                          iss_failed;
  logic                          resp_fail;
  logic                          iss_end;
  logic                          load;
  xfer_beats_t                   beats_rest;
  logic        [    BURST_W-1:0] burst_next;
  xfer_beats_t                   iss_rows;
  xfer_beats_t                   avail;

  // Memory beat m is ready once client beat m is buffered, and the extra
  // final memory beat once the last client beat is.
  assign iss_rows = slot_rows_q[iss_slot_q];
  assign avail      = iss_rows + xfer_beats_t'(slot_extra[iss_slot_q]
                   && (iss_rows == slot_in_beats[iss_slot_q]));
  assign iss_failed = slot_failed_q[iss_slot_q];
  assign beats_rest = beats_left_q - XFER_W'(burst_q);
  assign burst_next = dma_burst_length(beats_rest, next_beat_q[PAGE_W-1:0] + PAGE_W'(burst_q));

  // A failed transfer issues no further burst. Its buffered rows sit between
  // its sent rows and those of the next transfer, and rows are freed in ring
  // order, so they are skipped only after its last response.
  assign skip = iss_valid_q && iss_failed && slot_taken_q[iss_slot_q]
             && (slot_open_q[iss_slot_q] == '0);
  assign skip_rows = iss_rows - beats_sent_q;

  // A burst is requested only when all of its data is buffered. An error
  // response holds the request for one cycle, because the failure reaches
  // slot_failed_q only in the next cycle.
  assign resp_fail = resp_valid && resp_code[1];
  assign issue_valid = iss_valid_q && !iss_failed && !resp_fail
                    && (avail >= beats_sent_q + XFER_W'(burst_q));
  assign issue_addr = {next_beat_q, {BEAT_OFS_W{1'b0}}};
  assign issue_len = AXI_LEN_W'(burst_q - 1'b1);
  assign issue_first = (beats_sent_q == '0);
  assign issue_last = last_q;
  assign issue_shift = slot_shift[iss_slot_q];
  assign issue_end_lane = slot_end_lane[iss_slot_q];
  assign issue_extra = slot_extra[iss_slot_q];

  assign iss_end = (issue_grant && last_q) || skip;
  assign load = (to_load_q != '0) && (!iss_valid_q || iss_end);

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
      beats_sent_q <= '0;
      burst_q      <= slot_first[load_ptr_q];
      last_q       <= (slot_mem_beats[load_ptr_q] == XFER_W'(slot_first[load_ptr_q]));
    end else if (issue_grant) begin
      next_beat_q  <= next_beat_q + BEAT_ADDR_W'(burst_q);
      beats_left_q <= beats_rest;
      beats_sent_q <= beats_sent_q + XFER_W'(burst_q);
      burst_q      <= burst_next;
      last_q       <= (beats_rest == XFER_W'(burst_next));
    end
  end

  // ===========================================================================
  // Burst tags and responses
  // ===========================================================================
  // Write responses of one ID return in order, so the oldest open burst owns
  // each response.
  logic               tag_empty;
  // Occupancy is bounded by the open-burst limit and checked on the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [OPEN_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t              rsp_ptr_q;
  logic               rsp_valid_q;
  logic               rsp_err_q;
  logic  [       1:0] rsp_resp_q;
  logic               finish;

  ptd_dma_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(MAX_BURSTS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_grant),
      .push_data(iss_slot_q),
      .pop      (resp_valid),
      .head     (resp_slot),
      .empty    (tag_empty),
      .count    (tag_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_failed_q <= '0;
      slot_taken_q  <= '0;
      slot_issued_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_resp_q[s] <= RESP_OKAY;
        slot_rows_q[s] <= '0;
        slot_open_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (accept && alloc_ptr_q == slot_t'(s)) begin
          slot_failed_q[s] <= 1'b0;
          slot_taken_q[s]  <= 1'b0;
          slot_issued_q[s] <= 1'b0;
          slot_resp_q[s]   <= RESP_OKAY;
          slot_rows_q[s]   <= '0;
        end else begin
          if (resp_valid && resp_code[1] && !slot_failed_q[s] && resp_slot == slot_t'(s)) begin
            slot_failed_q[s] <= 1'b1;
            slot_resp_q[s]   <= resp_code;
          end
          if (take_end && in_slot_q == slot_t'(s)) begin
            slot_taken_q[s] <= 1'b1;
          end
          if (iss_valid_q && iss_end && iss_slot_q == slot_t'(s)) begin
            slot_issued_q[s] <= 1'b1;
          end
          if (buf_we && wr_slot_q == slot_t'(s)) begin
            slot_rows_q[s] <= slot_rows_q[s] + 1'b1;
          end
        end
        slot_open_q[s] <= slot_open_q[s]
            + OPEN_W'(issue_grant && iss_slot_q == slot_t'(s))
            - OPEN_W'(resp_valid && resp_slot == slot_t'(s));
      end
    end
  end

  // The oldest slot answers once its data is in and every burst is back
  assign finish = (used_q != '0) && !rsp_valid_q && slot_taken_q[rsp_ptr_q]
               && slot_issued_q[rsp_ptr_q] && (slot_open_q[rsp_ptr_q] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_ptr_q   <= '0;
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_resp_q  <= RESP_OKAY;
    end else begin
      if (finish) begin
        rsp_valid_q <= 1'b1;
        rsp_err_q   <= slot_failed_q[rsp_ptr_q];
        rsp_resp_q  <= slot_resp_q[rsp_ptr_q];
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
  if (SLOTS < 2 || !is_pow2(SLOTS)) begin : g_slots_check
    $error("SLOTS must be a power of two, at least 2");
  end
  if (BUF_BEATS < 2 || !is_pow2(BUF_BEATS)) begin : g_buffer_check
    $error("BUF_BEATS must be a power of two, at least 2");
  end

endmodule
