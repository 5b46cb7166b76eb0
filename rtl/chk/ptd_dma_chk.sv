// =============================================================================
// ptd_dma_chk.sv : DMA client and AXI4 port rules
// =============================================================================

module ptd_dma_chk
  import ptd_pkg::*;
#(
    parameter int unsigned                  MAX_BURSTS = 8,
    parameter logic        [WR_CLIENTS-1:0] WR_STOP    = '0
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input logic     [RD_CLIENTS-1:0]               rd_req_valid,
    input logic     [RD_CLIENTS-1:0]               rd_req_ready,
    input addr_t    [RD_CLIENTS-1:0]               rd_req_addr,
    input dma_len_t [RD_CLIENTS-1:0]               rd_req_len,
    input logic     [RD_CLIENTS-1:0]               rd_data_valid,
    input logic     [RD_CLIENTS-1:0]               rd_data_ready,
    input beat_t    [RD_CLIENTS-1:0]               rd_data,
    input logic     [RD_CLIENTS-1:0][BEAT_OFS_W:0] rd_data_bytes,
    input logic     [RD_CLIENTS-1:0]               rd_data_last,
    input logic     [RD_CLIENTS-1:0]               rd_data_err,
    input logic     [RD_CLIENTS-1:0][         1:0] rd_data_resp,

    // Write clients
    input logic     [WR_CLIENTS-1:0]      wr_req_valid,
    input logic     [WR_CLIENTS-1:0]      wr_req_ready,
    input addr_t    [WR_CLIENTS-1:0]      wr_req_addr,
    input dma_len_t [WR_CLIENTS-1:0]      wr_req_len,
    input logic     [WR_CLIENTS-1:0]      wr_data_valid,
    input logic     [WR_CLIENTS-1:0]      wr_data_ready,
    input beat_t    [WR_CLIENTS-1:0]      wr_data,
    input logic     [WR_CLIENTS-1:0]      wr_data_last,
    input logic     [WR_CLIENTS-1:0]      wr_rsp_valid,
    input logic     [WR_CLIENTS-1:0]      wr_rsp_ready,
    input logic     [WR_CLIENTS-1:0]      wr_rsp_err,
    input logic     [WR_CLIENTS-1:0][1:0] wr_rsp_resp,

    // AXI4 manager
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast
);

  localparam int unsigned BYTES_W = DMA_LEN_W + 1;
  localparam int unsigned BEATS_W = DMA_LEN_W - BEAT_OFS_W + 1;
  // A read slot is freed when its last beat enters the output FIFO, so a
  // client can hold a few more transfers than the DMA has slots.
  localparam int unsigned MAX_XFERS = 16;
  localparam int unsigned XFER_IDX_W = $clog2(MAX_XFERS);
  localparam int unsigned XFER_W = XFER_IDX_W + 1;
  // W can run ahead only of the bursts in the two-entry AW queue
  localparam int unsigned W_AHEAD = 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // AXI4 port
  // ===========================================================================
  ptd_axi_chk #(
      .ID_W      (AXI_ID_W),
      .ADDR_W    (ADDR_W),
      .DATA_W    (AXI_DATA_W),
      .LEN_W     (AXI_LEN_W),
      .MAX_BEATS (AXI_MAX_BEATS),
      .MAX_READS (MAX_BURSTS),
      .MAX_WRITES(MAX_BURSTS),
      .MAX_AHEAD (W_AHEAD)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  ar_id :
  assert property (m_axi_arvalid |-> m_axi_arid < AXI_ID_W'(RD_CLIENTS))
  else $error("FAIL: ARID %0d is not a read client", m_axi_arid);

  aw_id :
  assert property (m_axi_awvalid |-> m_axi_awid < AXI_ID_W'(WR_CLIENTS))
  else $error("FAIL: AWID %0d is not a write client", m_axi_awid);

  r_id :
  assert property (m_axi_rvalid |-> m_axi_rid < AXI_ID_W'(RD_CLIENTS))
  else $error("FAIL: RID %0d is not a read client", m_axi_rid);

  b_id :
  assert property (m_axi_bvalid |-> m_axi_bid < AXI_ID_W'(WR_CLIENTS))
  else $error("FAIL: BID %0d is not a write client", m_axi_bid);

  // ===========================================================================
  // Reset
  // ===========================================================================
  clients_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> rd_req_ready == '0 && rd_data_valid == '0
      && wr_req_ready == '0 && wr_data_ready == '0 && wr_rsp_valid == '0)
  else $error("FAIL: client port active in reset");

  // ===========================================================================
  // Read clients
  // ===========================================================================
  // Each client may hold up to MAX_XFERS transfers. The checker keeps their
  // lengths in request order and follows the oldest one.
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
    logic               req_hs;
    logic               data_hs;
    logic [BYTES_W-1:0] len_q   [MAX_XFERS];
    logic [ XFER_W-1:0] head_q;
    logic [ XFER_W-1:0] tail_q;
    logic [ XFER_W-1:0] count;
    logic [BYTES_W-1:0] taken_q;
    logic [BYTES_W-1:0] left;

    assign req_hs  = rd_req_valid[c] && rd_req_ready[c];
    assign data_hs = rd_data_valid[c] && rd_data_ready[c];
    assign count   = tail_q - head_q;
    assign left    = len_q[head_q[XFER_IDX_W-1:0]] - taken_q;

    always_ff @(posedge clk) begin
      if (req_hs) begin
        len_q[tail_q[XFER_IDX_W-1:0]] <= BYTES_W'(rd_req_len[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q  <= '0;
        tail_q  <= '0;
        taken_q <= '0;
      end else begin
        if (req_hs) begin
          tail_q <= tail_q + 1'b1;
        end
        if (data_hs && rd_data_last[c]) begin
          head_q  <= head_q + 1'b1;
          taken_q <= '0;
        end else if (data_hs) begin
          taken_q <= taken_q + BYTES_W'(rd_data_bytes[c]);
        end
      end
    end

    req_hold :
    assert property (rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] && $stable(
        rd_req_addr[c]
    ) && $stable(
        rd_req_len[c]
    ))
    else $error("FAIL: read client %0d dropped or changed its request", c);

    req_len :
    assert property (rd_req_valid[c] |-> rd_req_len[c] != '0)
    else $error("FAIL: read client %0d requested zero bytes", c);

    xfer_limit :
    assert property (req_hs |-> count < XFER_W'(MAX_XFERS))
    else $error("FAIL: read client %0d accepted more than %0d transfers", c, MAX_XFERS);

    data_hold :
    assert property (rd_data_valid[c] && !rd_data_ready[c] |=> rd_data_valid[c] && $stable(
        {rd_data[c], rd_data_bytes[c], rd_data_last[c], rd_data_err[c], rd_data_resp[c]}
    ))
    else $error("FAIL: read client %0d data changed before its handshake", c);

    data_in_transfer :
    assert property (rd_data_valid[c] |-> count != '0)
    else $error("FAIL: read client %0d data outside a transfer", c);

    error_beat :
    assert property (rd_data_valid[c] && rd_data_err[c] |-> rd_data_last[c]
        && rd_data_bytes[c] == '0 && rd_data_resp[c][1])
    else $error("FAIL: read client %0d error beat form", c);

    data_beat :
    assert property (rd_data_valid[c] && !rd_data_err[c] |-> rd_data_resp[c] == RESP_OKAY
        && rd_data_bytes[c] != '0 && BYTES_W'(rd_data_bytes[c]) <= left
        && rd_data_last[c] == (BYTES_W'(rd_data_bytes[c]) == left)
        && (rd_data_last[c] || rd_data_bytes[c] == (BEAT_OFS_W + 1)'(BEAT_BYTES)))
    else $error("FAIL: read client %0d beat of %0d bytes with %0d left", c, rd_data_bytes[c], left);
  end

  // ===========================================================================
  // Write clients
  // ===========================================================================
  // Data follows the transfers in request order, and one response follows
  // each transfer whose data is complete, in the same order.
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr
    logic               req_hs;
    logic               data_hs;
    logic               rsp_hs;
    logic [BEATS_W-1:0] beats_q    [MAX_XFERS];
    logic [ XFER_W-1:0] tail_q;
    logic [ XFER_W-1:0] data_ptr_q;
    logic [ XFER_W-1:0] rsp_ptr_q;
    logic [BEATS_W-1:0] sent_q;
    logic [BEATS_W-1:0] left;

    assign req_hs  = wr_req_valid[c] && wr_req_ready[c];
    assign data_hs = wr_data_valid[c] && wr_data_ready[c];
    assign rsp_hs  = wr_rsp_valid[c] && wr_rsp_ready[c];
    assign left    = beats_q[data_ptr_q[XFER_IDX_W-1:0]] - sent_q;

    always_ff @(posedge clk) begin
      if (req_hs) begin
        beats_q[tail_q[XFER_IDX_W-1:0]] <=
            BEATS_W'((BYTES_W'(wr_req_len[c]) + BYTES_W'(BEAT_BYTES - 1)) >> BEAT_OFS_W);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tail_q     <= '0;
        data_ptr_q <= '0;
        rsp_ptr_q  <= '0;
        sent_q     <= '0;
      end else begin
        if (req_hs) begin
          tail_q <= tail_q + 1'b1;
        end
        if (data_hs && left == BEATS_W'(1)) begin
          data_ptr_q <= data_ptr_q + 1'b1;
          sent_q     <= '0;
        end else if (data_hs) begin
          sent_q <= sent_q + 1'b1;
        end
        if (rsp_hs) begin
          rsp_ptr_q <= rsp_ptr_q + 1'b1;
        end
      end
    end

    req_hold :
    assert property (wr_req_valid[c] && !wr_req_ready[c] |=> wr_req_valid[c] && $stable(
        wr_req_addr[c]
    ) && $stable(
        wr_req_len[c]
    ))
    else $error("FAIL: write client %0d dropped or changed its request", c);

    req_len :
    assert property (wr_req_valid[c] |-> wr_req_len[c] != '0)
    else $error("FAIL: write client %0d requested zero bytes", c);

    xfer_limit :
    assert property (req_hs |-> XFER_W'(tail_q - rsp_ptr_q) < XFER_W'(MAX_XFERS))
    else $error("FAIL: write client %0d accepted more than %0d transfers", c, MAX_XFERS);

    data_hold :
    assert property (wr_data_valid[c] && !wr_data_ready[c] |=> wr_data_valid[c] && $stable(
        wr_data[c]
    ) && $stable(
        wr_data_last[c]
    ))
    else $error("FAIL: write client %0d data changed before its handshake", c);

    ready_in_transfer :
    assert property (wr_data_ready[c] |-> data_ptr_q != tail_q)
    else $error("FAIL: write client %0d data ready outside a transfer", c);

    data_last :
    assert property (data_hs |-> wr_data_last[c] == (left == BEATS_W'(1)))
    else $error("FAIL: write client %0d last flag with %0d beats left", c, left);

    rsp_after_data :
    assert property (wr_rsp_valid[c] |-> rsp_ptr_q != data_ptr_q)
    else $error("FAIL: write client %0d response before all data", c);

    rsp_hold :
    assert property (wr_rsp_valid[c] && !wr_rsp_ready[c] |=> wr_rsp_valid[c] && $stable(
        wr_rsp_err[c]
    ) && $stable(
        wr_rsp_resp[c]
    ))
    else $error("FAIL: write client %0d response changed before its handshake", c);

    // A transfer ended by a stop comes back with err set and OKAY
    // A stopping client shows no new burst on AW from the cycle after its
    // failed response until it holds no transfer and requests none. A burst
    // shown before stays until its handshake. Unwritten responses come only
    // in that window.
    if (WR_STOP[c]) begin : g_stop
      logic stopped_q;
      logic aw_held_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          stopped_q <= 1'b0;
          aw_held_q <= 1'b0;
        end else begin
          if (m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_W'(c) && m_axi_bresp[1]) begin
            stopped_q <= 1'b1;
          end else if (tail_q == rsp_ptr_q && !wr_req_valid[c]) begin
            stopped_q <= 1'b0;
          end
          aw_held_q <= m_axi_awvalid && !m_axi_awready;
        end
      end

      stop_no_aw :
      assert property (stopped_q && m_axi_awvalid && m_axi_awid == AXI_ID_W'(c) |-> aw_held_q)
      else $error("FAIL: write client %0d burst on AW after a failed response", c);

      stop_unwritten :
      assert property (wr_rsp_valid[c] && wr_rsp_err[c] && wr_rsp_resp[c] == RESP_OKAY |->
                       stopped_q)
      else $error("FAIL: write client %0d unwritten response outside a stop", c);
    end

    rsp_form :
    assert property (wr_rsp_valid[c] |-> wr_rsp_err[c] == wr_rsp_resp[c][1] ||
                     (WR_STOP[c] && wr_rsp_err[c] && wr_rsp_resp[c] == RESP_OKAY))
    else $error("FAIL: write client %0d response code", c);
  end

endmodule

bind ptd_dma ptd_dma_chk #(
    .MAX_BURSTS(MAX_BURSTS),
    .WR_STOP   (WR_STOP)
) u_dma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_addr  (rd_req_addr),
    .rd_req_len   (rd_req_len),
    .rd_data_valid(rd_data_valid),
    .rd_data_ready(rd_data_ready),
    .rd_data      (rd_data),
    .rd_data_bytes(rd_data_bytes),
    .rd_data_last (rd_data_last),
    .rd_data_err  (rd_data_err),
    .rd_data_resp (rd_data_resp),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_addr  (wr_req_addr),
    .wr_req_len   (wr_req_len),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data      (wr_data),
    .wr_data_last (wr_data_last),
    .wr_rsp_valid (wr_rsp_valid),
    .wr_rsp_ready (wr_rsp_ready),
    .wr_rsp_err   (wr_rsp_err),
    .wr_rsp_resp  (wr_rsp_resp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast)
);
