// =============================================================================
// ptd_dma_wr.sv : DMA write engine, AW issue and W realignment
// =============================================================================

module ptd_dma_wr
  import ptd_pkg::*;
#(
    parameter int unsigned                  MAX_BURSTS = 8,
    parameter logic        [WR_CLIENTS-1:0] STOP       = '0
) (
    input logic clk,
    input logic rst_n,

    // Clients
    input  logic     [WR_CLIENTS-1:0]      req_valid,
    output logic     [WR_CLIENTS-1:0]      req_ready,
    input  addr_t    [WR_CLIENTS-1:0]      req_addr,
    input  dma_len_t [WR_CLIENTS-1:0]      req_len,
    input  logic     [WR_CLIENTS-1:0]      data_valid,
    output logic     [WR_CLIENTS-1:0]      data_ready,
    input  beat_t    [WR_CLIENTS-1:0]      data,
    input  logic     [WR_CLIENTS-1:0]      data_last,
    output logic     [WR_CLIENTS-1:0]      rsp_valid,
    input  logic     [WR_CLIENTS-1:0]      rsp_ready,
    output logic     [WR_CLIENTS-1:0]      rsp_err,
    output logic     [WR_CLIENTS-1:0][1:0] rsp_resp,

    // AXI4 write address, data and response
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  localparam int unsigned OPEN_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam int unsigned W_DEPTH = 5;
  localparam int unsigned W_SLOT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned CLIENT_W = $clog2(WR_CLIENTS);
  localparam int unsigned BEAT_IDX_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned ORDER_PTR_W = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1;
  localparam logic [ORDER_PTR_W-1:0] ORDER_LAST = ORDER_PTR_W'(MAX_BURSTS - 1);

  // Each burst carries the alignment of its transfer
  typedef struct packed {
    logic [BEAT_OFS_W-1:0] shift;
    logic [BEAT_OFS_W-1:0] end_lane;
    logic                  extra;
    logic                  first;
    logic                  last;
  } geometry_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]    client;
    addr_t                  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [ORDER_PTR_W-1:0] order_slot;
  } aw_entry_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]   client;
    logic [BEAT_IDX_W-1:0] end_beat;
    geometry_t             geometry;
  } order_entry_t;

  typedef struct packed {
    beat_t                 data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  // ===========================================================================
  // Per-client channels
  // ===========================================================================
  logic  [WR_CLIENTS-1:0]                 issue_valid;
  addr_t [WR_CLIENTS-1:0]                 issue_addr;
  logic  [WR_CLIENTS-1:0][ AXI_LEN_W-1:0] issue_len;
  logic  [WR_CLIENTS-1:0]                 issue_first;
  logic  [WR_CLIENTS-1:0]                 issue_last;
  logic  [WR_CLIENTS-1:0][BEAT_OFS_W-1:0] issue_shift;
  logic  [WR_CLIENTS-1:0][BEAT_OFS_W-1:0] issue_end_lane;
  logic  [WR_CLIENTS-1:0]                 issue_extra;
  logic  [WR_CLIENTS-1:0]                 grant;
  logic  [WR_CLIENTS-1:0]                 queued;
  logic  [WR_CLIENTS-1:0]                 resp_valid;
  logic  [WR_CLIENTS-1:0]                 resp_unwritten;
  // Only stopping clients look at busy
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [WR_CLIENTS-1:0]                 busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [WR_CLIENTS-1:0]                 stop_q;
  logic  [WR_CLIENTS-1:0]                 buf_re;
  beat_t [WR_CLIENTS-1:0]                 buf_rdata;

  logic                                   b_valid_q;
  logic  [  AXI_ID_W-1:0]                 b_id_q;
  logic  [           1:0]                 b_resp_q;

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    assign resp_valid[c] = (b_valid_q && (b_id_q == AXI_ID_W'(c))) || resp_unwritten[c];

    ptd_dma_wr_client #(
        .BUF_BEATS (dma_wr_buf_beats(c)),
        .SLOTS     (dma_wr_slots(c)),
        .MAX_BURSTS(MAX_BURSTS)
    ) u_client (
        .clk           (clk),
        .rst_n         (rst_n),
        .req_valid     (req_valid[c]),
        .req_ready     (req_ready[c]),
        .req_addr      (req_addr[c]),
        .req_len       (req_len[c]),
        .data_valid    (data_valid[c]),
        .data_ready    (data_ready[c]),
        .data          (data[c]),
        .data_last     (data_last[c]),
        .rsp_valid     (rsp_valid[c]),
        .rsp_ready     (rsp_ready[c]),
        .rsp_err       (rsp_err[c]),
        .rsp_resp      (rsp_resp[c]),
        .issue_valid   (issue_valid[c]),
        .issue_addr    (issue_addr[c]),
        .issue_len     (issue_len[c]),
        .issue_first   (issue_first[c]),
        .issue_last    (issue_last[c]),
        .issue_shift   (issue_shift[c]),
        .issue_end_lane(issue_end_lane[c]),
        .issue_extra   (issue_extra[c]),
        .issue_grant   (grant[c]),
        .issue_queued  (queued[c]),
        .resp_valid    (resp_valid[c]),
        .resp_code     (b_resp_q),
        .resp_unwritten(resp_unwritten[c]),
        .flush         (stop_q[c]),
        .busy          (busy[c]),
        .buf_re        (buf_re[c]),
        .buf_rdata     (buf_rdata[c])
    );
  end

  // ===========================================================================
  // Burst arbitration and AW queue
  // ===========================================================================
  logic         [     OPEN_W-1:0] open_q;
  logic         [ AW_COUNT_W-1:0] aw_count;
  logic                           aw_empty;
  logic                           aw_pop;
  logic                           burst_done;
  logic                           aw_shown_q;
  logic                           drop;
  logic         [     OPEN_W-1:0] unwritten_count;
  aw_entry_t                      aw_push_data;
  aw_entry_t                      aw_head;
  order_entry_t                   order_push_data;
  logic         [ORDER_PTR_W-1:0] order_wr_q;

  ptd_dma_arb #(
      .CLIENTS(WR_CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(issue_valid),
      .enable ((aw_count < AW_COUNT_W'(AW_DEPTH)) && (open_q < OPEN_W'(MAX_BURSTS))),
      .grant  (grant)
  );

  // A grant pushes the burst into the AW queue and the W order together
  always_comb begin
    aw_push_data    = '0;
    order_push_data = '0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (grant[c]) begin
        aw_push_data = '{
            client: CLIENT_W'(c),
            addr: issue_addr[c],
            len: issue_len[c],
            order_slot: order_wr_q
        };
        order_push_data = '{
            client: CLIENT_W'(c),
            end_beat: BEAT_IDX_W'(issue_len[c]),
            geometry: '{
                shift: issue_shift[c],
                end_lane: issue_end_lane[c],
                extra: issue_extra[c],
                first: issue_first[c],
                last: issue_last[c]
            }
        };
      end
    end
  end

  ptd_dma_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant != '0),
      .push_data(aw_push_data),
      .pop      (aw_pop),
      .head     (aw_head),
      .empty    (aw_empty),
      .count    (aw_count)
  );

  // A burst of a stopped client that has not been shown on AW is dropped
  // from the queue head. One shown before the stop stays, because AWVALID
  // must not fall before its handshake.
  assign drop          = !aw_empty && stop_q[aw_head.client] && !aw_shown_q;

  // Valid and ready are gated by rst_n because the queue state is unknown
  // until the first reset edge.
  assign m_axi_awvalid = rst_n && !aw_empty && !drop;
  assign m_axi_awid    = AXI_ID_W'(aw_head.client);
  assign m_axi_awaddr  = aw_head.addr;
  assign m_axi_awlen   = aw_head.len;
  assign m_axi_awsize  = 3'(BEAT_OFS_W);
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign aw_pop        = (m_axi_awvalid && m_axi_awready) || drop;

  // Bursts of each client in the AW queue
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_queued
    logic [AW_COUNT_W-1:0] queued_c_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued_c_q <= '0;
      end else begin
        queued_c_q <= queued_c_q + AW_COUNT_W'(grant[c])
            - AW_COUNT_W'(aw_pop && aw_head.client == CLIENT_W'(c));
      end
    end

    assign queued[c] = queued_c_q != '0;
  end

  assign burst_done = b_valid_q && (b_id_q < AXI_ID_W'(WR_CLIENTS));

  always_comb begin
    unwritten_count = '0;
    for (int c = 0; c < WR_CLIENTS; c++) unwritten_count += OPEN_W'(resp_unwritten[c]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= '0;
      aw_shown_q <= 1'b0;
    end else begin
      open_q     <= open_q + OPEN_W'(grant != '0) - OPEN_W'(burst_done) - unwritten_count;
      aw_shown_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  // ===========================================================================
  // W order
  // ===========================================================================
  // W bursts follow the grants in AW order and never wait for AWREADY. A
  // burst of a stopping client is released to W only once it is shown on AW
  // or dropped, because a stop must not drop a burst whose W beats have
  // left. A dropped burst still reads its rows from the client buffer, which
  // keeps the buffer in order, but its beats never reach the W queue.
  logic                                    order_empty;
  logic                                    order_pop;
  // Occupancy is bounded by the open-burst limit and checked on the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(MAX_BURSTS+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  order_entry_t                            order_head;
  logic         [         ORDER_PTR_W-1:0] order_rd_q;
  logic         [          MAX_BURSTS-1:0] release_q;
  logic         [          MAX_BURSTS-1:0] keep_q;
  logic                                    order_release;
  logic                                    order_keep;

  ptd_dma_fifo #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(MAX_BURSTS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant != '0),
      .push_data(order_push_data),
      .pop      (order_pop),
      .head     (order_head),
      .empty    (order_empty),
      .count    (order_count)
  );

  // Slot pointers of the order FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (grant != '0) begin
        order_wr_q <= (order_wr_q == ORDER_LAST) ? '0 : order_wr_q + 1'b1;
      end
      if (order_pop) begin
        order_rd_q <= (order_rd_q == ORDER_LAST) ? '0 : order_rd_q + 1'b1;
      end
    end
  end

  // Release and keep flags per slot. The open-burst limit equals the order
  // depth, so a slot is not granted again while its burst waits on AW.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= '0;
      keep_q    <= '0;
    end else begin
      if (grant != '0) begin
        release_q[order_wr_q] <= !STOP[order_push_data.client];
        keep_q[order_wr_q]    <= 1'b1;
      end
      if (!aw_empty && STOP[aw_head.client] && (m_axi_awvalid || drop)) begin
        release_q[aw_head.order_slot] <= 1'b1;
        keep_q[aw_head.order_slot]    <= !drop;
      end
    end
  end

  assign order_release = release_q[order_rd_q];
  assign order_keep    = keep_q[order_rd_q];

  // ===========================================================================
  // W beat issue
  // ===========================================================================
  logic  [BEAT_IDX_W-1:0] beat_q;
  logic  [  W_SLOT_W-1:0] w_count;
  logic  [    W_SLOT_W:0] w_pending;
  logic                   send;
  logic                   send_end;
  logic                   send_first;
  logic                   send_last;
  logic                   send_read;

  logic                   fetch_valid_q;
  logic                   fetch_keep_q;
  logic  [  CLIENT_W-1:0] fetch_client_q;
  logic                   fetch_read_q;
  logic                   fetch_first_q;
  logic                   fetch_last_q;
  logic                   fetch_end_q;
  logic  [BEAT_OFS_W-1:0] fetch_shift_q;
  logic  [BEAT_OFS_W-1:0] fetch_end_lane_q;

  logic                   rotate_valid_q;
  logic                   rotate_keep_q;
  logic  [  CLIENT_W-1:0] rotate_client_q;
  beat_t                  rotate_data_q;
  logic                   rotate_read_q;
  logic                   rotate_first_q;
  logic                   rotate_last_q;
  logic                   rotate_end_q;
  logic  [BEAT_OFS_W-1:0] rotate_shift_q;
  logic  [BEAT_OFS_W-1:0] rotate_end_lane_q;

  logic                   merge_valid_q;
  logic                   merge_keep_q;
  logic  [  CLIENT_W-1:0] merge_client_q;
  beat_t                  merge_data_q;
  logic                   merge_read_q;
  logic                   merge_first_q;
  logic                   merge_last_q;
  logic                   merge_end_q;
  logic  [BEAT_OFS_W-1:0] merge_shift_q;
  logic  [BEAT_OFS_W-1:0] merge_end_lane_q;

  // Beats in the pipeline hold a W queue slot, so the RAM reads never stall
  assign w_pending = (W_SLOT_W + 1)'(w_count) + (W_SLOT_W + 1)'(fetch_valid_q)
                   + (W_SLOT_W + 1)'(rotate_valid_q) + (W_SLOT_W + 1)'(merge_valid_q);
  assign send = !order_empty && order_release && (w_pending < (W_SLOT_W + 1)'(W_DEPTH));
  assign send_end = (beat_q == order_head.end_beat);
  assign send_first = order_head.geometry.first && (beat_q == '0);
  assign send_last = order_head.geometry.last && send_end;
  assign order_pop = send && send_end;

  // The extra final beat of an unaligned transfer comes from the held beat
  assign send_read = !(send_last && order_head.geometry.extra);

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_buf_re
    assign buf_re[c] = send && send_read && (order_head.client == CLIENT_W'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q         <= '0;
      fetch_valid_q  <= 1'b0;
      rotate_valid_q <= 1'b0;
      merge_valid_q  <= 1'b0;
    end else begin
      if (send) begin
        beat_q <= send_end ? '0 : beat_q + 1'b1;
      end
      fetch_valid_q  <= send;
      rotate_valid_q <= fetch_valid_q;
      merge_valid_q  <= rotate_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    fetch_client_q   <= order_head.client;
    fetch_keep_q     <= order_keep;
    fetch_read_q     <= send_read;
    fetch_first_q    <= send_first;
    fetch_last_q     <= send_last;
    fetch_end_q      <= send_end;
    fetch_shift_q    <= order_head.geometry.shift;
    fetch_end_lane_q <= order_head.geometry.end_lane;
  end

  // ===========================================================================
  // Fetch and rotate
  // ===========================================================================
  // Client lane j moves to memory lane (j + offset) mod 32
  function automatic beat_t rotate_up(beat_t value, logic [BEAT_OFS_W-1:0] lanes);
    return AXI_DATA_W'({value, value} >> {-lanes, 3'b000});
  endfunction

  always_ff @(posedge clk) begin
    rotate_client_q   <= fetch_client_q;
    rotate_keep_q     <= fetch_keep_q;
    rotate_data_q     <= buf_rdata[fetch_client_q];
    rotate_read_q     <= fetch_read_q;
    rotate_first_q    <= fetch_first_q;
    rotate_last_q     <= fetch_last_q;
    rotate_end_q      <= fetch_end_q;
    rotate_shift_q    <= fetch_shift_q;
    rotate_end_lane_q <= fetch_end_lane_q;
  end

  always_ff @(posedge clk) begin
    merge_client_q   <= rotate_client_q;
    merge_keep_q     <= rotate_keep_q;
    merge_data_q     <= rotate_up(rotate_data_q, rotate_shift_q);
    merge_read_q     <= rotate_read_q;
    merge_first_q    <= rotate_first_q;
    merge_last_q     <= rotate_last_q;
    merge_end_q      <= rotate_end_q;
    merge_shift_q    <= rotate_shift_q;
    merge_end_lane_q <= rotate_end_lane_q;
  end

  // ===========================================================================
  // Merge and W queue
  // ===========================================================================
  beat_t    [WR_CLIENTS-1:0] held_q;
  logic     [AXI_STRB_W-1:0] low_lanes;
  logic     [AXI_STRB_W-1:0] tail_lanes;
  beat_t                     low_mask;
  logic     [AXI_STRB_W-1:0] strb;
  w_entry_t                  w_push_data;
  w_entry_t                  w_head;
  logic                      w_empty;
  logic                      w_pop;

  // Lanes below the offset hold the end of the previous client beat
  always_comb begin
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      low_lanes[lane]     = (BEAT_OFS_W'(lane) < merge_shift_q);
      tail_lanes[lane]    = (BEAT_OFS_W'(lane) <= merge_end_lane_q);
      low_mask[lane*8+:8] = {8{low_lanes[lane]}};
    end
  end

  assign strb = (merge_first_q ? ~low_lanes : '1) & (merge_last_q ? tail_lanes : '1);

  assign w_push_data = '{
          data: (held_q[merge_client_q] & low_mask) | (merge_data_q & ~low_mask),
          strb: strb,
          last: merge_end_q
      };

  always_ff @(posedge clk) begin
    if (merge_valid_q && merge_read_q) begin
      held_q[merge_client_q] <= merge_data_q;
    end
  end

  ptd_dma_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (merge_valid_q && merge_keep_q),
      .push_data(w_push_data),
      .pop      (w_pop),
      .head     (w_head),
      .empty    (w_empty),
      .count    (w_count)
  );

  assign m_axi_wvalid = rst_n && !w_empty;
  assign m_axi_wdata  = w_head.data;
  assign m_axi_wstrb  = w_head.strb;
  assign m_axi_wlast  = w_head.last;
  assign w_pop        = m_axi_wvalid && m_axi_wready;

  // ===========================================================================
  // B input
  // ===========================================================================
  logic bready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid && bready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
  end

  assign m_axi_bready = rst_n && bready_q;

  // ===========================================================================
  // Stop after a failed response
  // ===========================================================================
  // A failed response of a stopping client stops it from the next cycle. Its
  // bursts still queued are dropped and its later transfers return unwritten
  // until it holds no transfer and requests none. The stop is set from the B
  // port directly, so no burst of the client is shown on AW after the cycle
  // of the failed response.
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_stop
    if (STOP[c]) begin : g_on
      logic              stop_c_q;
      logic [OPEN_W-1:0] open_c_q;
      logic [OPEN_W-1:0] dropped_q;
      logic [OPEN_W-1:0] drained_q;
      logic              drop_c;
      logic              drain_c;

      assign stop_q[c] = stop_c_q;
      assign drop_c = drop && aw_head.client == CLIENT_W'(c);
      assign drain_c = order_pop && !order_keep && order_head.client == CLIENT_W'(c);

      // A dropped burst closes once its rows are read and every shown burst
      // of the client has its response, so bursts close in issue order.
      assign resp_unwritten[c] = drained_q != '0 && open_c_q == dropped_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          stop_c_q  <= 1'b0;
          open_c_q  <= '0;
          dropped_q <= '0;
          drained_q <= '0;
        end else begin
          if (m_axi_bvalid && bready_q && m_axi_bid == AXI_ID_W'(c) && m_axi_bresp[1]) begin
            stop_c_q <= 1'b1;
          end else if (!busy[c] && !req_valid[c]) begin
            stop_c_q <= 1'b0;
          end
          open_c_q  <= open_c_q + OPEN_W'(grant[c]) - OPEN_W'(resp_valid[c]);
          dropped_q <= dropped_q + OPEN_W'(drop_c) - OPEN_W'(resp_unwritten[c]);
          drained_q <= drained_q + OPEN_W'(drain_c) - OPEN_W'(resp_unwritten[c]);
        end
      end
    end else begin : g_off
      assign stop_q[c]         = 1'b0;
      assign resp_unwritten[c] = 1'b0;
    end
  end

endmodule
