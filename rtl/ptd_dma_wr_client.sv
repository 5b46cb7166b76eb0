// =============================================================================
// ptd_dma_wr_client.sv : one DMA write client with its send buffer
// =============================================================================

module ptd_dma_wr_client
  import ptd_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 64,
    parameter int unsigned OPEN_W    = 4
) (
    input logic clk,
    input logic rst_n,

    // Client request
    input  logic     req_valid,
    output logic     req_ready,
    input  addr_t    req_addr,
    input  dma_len_t req_len,

    // Client data, taken once the request is accepted and up to data_last
    // even after a failure
    input  logic  data_valid,
    output logic  data_ready,
    input  beat_t data,
    // The beat count ends the transfer, and the bound checker compares
    // data_last against it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  data_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // Client response
    output logic       rsp_valid,
    input  logic       rsp_ready,
    output logic       rsp_err,
    output logic [1:0] rsp_resp,

    // Burst request to the arbiter
    output logic                  issue_valid,
    output addr_t                 issue_addr,
    output logic  [AXI_LEN_W-1:0] issue_len,
    output logic                  issue_first,
    output logic                  issue_last,
    input  logic                  issue_grant,

    // Write response of one of this client's bursts
    input logic       resp_valid,
    input logic [1:0] resp_code,

    // Buffer read port and transfer geometry for the W engine
    input  logic                   buf_re,
    output beat_t                  buf_rdata,
    output logic  [BEAT_OFS_W-1:0] shift,
    output logic  [BEAT_OFS_W-1:0] end_lane,
    output logic                   extra
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;
  localparam int unsigned XFER_W = DMA_LEN_W - BEAT_OFS_W + 1;
  localparam int unsigned SPAN_W = DMA_LEN_W + 1;
  localparam int unsigned BURST_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned BLOCK_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned FILL_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned AVAIL_W = $clog2(BUF_BEATS + 2);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam logic [PTR_W-1:0] LAST_ROW = PTR_W'(BUF_BEATS - 1);

  typedef logic [XFER_W-1:0] xfer_beats_t;

  // ===========================================================================
  // Transfer set-up
  // ===========================================================================
  logic                         accept;
  logic                         take;
  logic                         finish;
  logic                         rsp_done;
  logic                         busy_q;
  logic                         req_ready_q;

  logic        [BEAT_OFS_W-1:0] start_lane;
  xfer_beats_t                  mem_beats;
  xfer_beats_t                  in_beats;

  assign accept = req_valid && req_ready_q;
  assign take = data_valid && data_ready;
  assign rsp_done = rsp_valid && rsp_ready;
  assign start_lane = req_addr[BEAT_OFS_W-1:0];
  assign mem_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(start_lane) + SPAN_W'(BEAT_BYTES - 1))
                             >> BEAT_OFS_W);
  assign in_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(BEAT_BYTES - 1)) >> BEAT_OFS_W);

  logic [BEAT_OFS_W-1:0] shift_q;
  logic [BEAT_OFS_W-1:0] end_lane_q;
  logic                  extra_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      req_ready_q <= 1'b0;
      shift_q     <= '0;
      end_lane_q  <= '0;
      extra_q     <= 1'b0;
    end else begin
      busy_q      <= accept || (busy_q && !rsp_done);
      req_ready_q <= !(accept || (busy_q && !rsp_done));
      if (accept) begin
        shift_q    <= start_lane;
        end_lane_q <= start_lane + req_len[BEAT_OFS_W-1:0] - 1'b1;
        extra_q    <= (mem_beats != in_beats);
      end
    end
  end

  assign req_ready = req_ready_q;
  assign shift     = shift_q;
  assign end_lane  = end_lane_q;
  assign extra     = extra_q;

  // ===========================================================================
  // Client data intake
  // ===========================================================================
  xfer_beats_t              in_left_q;
  logic                     in_done_q;
  logic                     in_valid_q;
  logic                     in_last_q;
  beat_t                    in_data_q;
  logic                     data_ready_q;
  logic                     err_q;
  logic                     buf_we;
  logic        [FILL_W-1:0] fill_q;
  logic        [FILL_W-1:0] fill_next;
  logic                     in_done_next;
  logic                     err_next;
  logic                     busy_next;

  // Beats of a failed transfer never reach the buffer
  assign buf_we       = in_valid_q && !err_q;
  assign fill_next    = finish && err_q ? '0 : fill_q + FILL_W'(buf_we) - FILL_W'(buf_re);
  assign in_done_next = !accept && (in_done_q || (take && (in_left_q == XFER_W'(1))));
  assign err_next     = !accept && (err_q || (resp_valid && resp_code[1]));
  assign busy_next    = accept || (busy_q && !rsp_done);

  // Ready is registered and exact, so the last free row can be filled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_ready_q <= 1'b0;
      in_left_q    <= '0;
      in_done_q    <= 1'b0;
      in_valid_q   <= 1'b0;
      in_last_q    <= 1'b0;
    end else begin
      data_ready_q <= busy_next && !in_done_next
                   && (err_next || ({1'b0, fill_next} + (FILL_W + 1)'(take))
                                   < (FILL_W + 1)'(BUF_BEATS));
      in_done_q <= in_done_next;
      in_valid_q <= take;
      in_last_q <= take && (in_left_q == XFER_W'(1));
      if (accept) begin
        in_left_q <= in_beats;
      end else if (take) begin
        in_left_q <= in_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_data_q <= data;
    end
  end

  assign data_ready = data_ready_q;

  // ===========================================================================
  // Send buffer
  // ===========================================================================
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;

  // A failed transfer leaves unsent rows behind, and they are dropped at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else begin
      if (buf_we) begin
        wr_ptr_q <= (wr_ptr_q == LAST_ROW) ? '0 : wr_ptr_q + 1'b1;
      end
      if (finish && err_q) begin
        rd_ptr_q <= wr_ptr_q;
      end else if (buf_re) begin
        rd_ptr_q <= (rd_ptr_q == LAST_ROW) ? '0 : rd_ptr_q + 1'b1;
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
      .wdata(in_data_q),
      .re   (buf_re),
      .raddr(rd_ptr_q),
      .rdata(buf_rdata)
  );

  // ===========================================================================
  // Burst issue
  // ===========================================================================
  logic        [BEAT_ADDR_W-1:0] next_beat_q;
  xfer_beats_t                   beats_left_q;
  logic        [    BURST_W-1:0] burst_q;
  logic                          more_q;
  logic                          last_q;
  logic                          fresh_q;
  logic                          started_q;
  logic        [    AVAIL_W-1:0] avail_q;
  logic        [    AVAIL_W-1:0] avail_add;

  logic        [    BURST_W-1:0] block_room;
  logic        [    BURST_W-1:0] burst_next;

  assign block_room = BURST_W'(AXI_MAX_BEATS) - BURST_W'(next_beat_q[BLOCK_W-1:0]);
  assign burst_next = (beats_left_q < XFER_W'(block_room)) ? BURST_W'(beats_left_q) : block_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
      more_q  <= 1'b0;
      last_q  <= 1'b0;
      burst_q <= '0;
    end else begin
      fresh_q <= !(accept || issue_grant);
      more_q  <= (beats_left_q != '0);
      last_q  <= (beats_left_q == XFER_W'(burst_next));
      burst_q <= burst_next;
    end
  end

  // Memory beat m is ready once client beat m is buffered, and the extra
  // final memory beat is ready together with the last client beat.
  assign avail_add   = buf_we ? AVAIL_W'(1) + AVAIL_W'(in_last_q && extra_q) : '0;

  // A burst is requested only when all of its data is buffered
  assign issue_valid = busy_q && fresh_q && more_q && !err_q && (avail_q >= AVAIL_W'(burst_q));
  assign issue_addr  = {next_beat_q, {BEAT_OFS_W{1'b0}}};
  assign issue_len   = AXI_LEN_W'(burst_q - 1'b1);
  assign issue_first = !started_q;
  assign issue_last  = last_q;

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
      started_q    <= 1'b0;
      avail_q      <= '0;
    end else if (accept) begin
      beats_left_q <= mem_beats;
      started_q    <= 1'b0;
      avail_q      <= '0;
    end else begin
      if (issue_grant) begin
        beats_left_q <= beats_left_q - XFER_W'(burst_q);
        started_q    <= 1'b1;
      end
      avail_q <= avail_q + avail_add - (issue_grant ? AVAIL_W'(burst_q) : '0);
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================
  logic [OPEN_W-1:0] open_q;
  logic [       1:0] err_resp_q;
  logic              rsp_valid_q;
  logic              rsp_err_q;
  logic [       1:0] rsp_resp_q;

  // Finish when every beat is in and every issued burst has its response
  assign finish = busy_q && !rsp_valid_q && in_done_q && !in_valid_q && (open_q == '0)
               && (err_q || (beats_left_q == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q      <= '0;
      err_q       <= 1'b0;
      err_resp_q  <= RESP_OKAY;
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_resp_q  <= RESP_OKAY;
    end else begin
      open_q <= open_q + OPEN_W'(issue_grant) - OPEN_W'(resp_valid);
      err_q  <= err_next;
      if (accept) begin
        err_resp_q <= RESP_OKAY;
      end else if (resp_valid && resp_code[1] && !err_q) begin
        err_resp_q <= resp_code;
      end
      if (finish) begin
        rsp_valid_q <= 1'b1;
        rsp_err_q   <= err_q;
        rsp_resp_q  <= err_resp_q;
      end else if (rsp_done) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_err   = rsp_err_q;
  assign rsp_resp  = rsp_resp_q;

endmodule
