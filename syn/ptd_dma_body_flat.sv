// =============================================================================
// ptd_dma_body_flat.sv : ptd_dma without its clients, for layout
// =============================================================================

// The sub-units of the other pieces are cut out in synthesis (PTD_CUT in
// config.mk), and their connections become ports of this piece.
module ptd_dma_body_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RD_CLIENTS-1:0] rd_req_valid,
    input addr_t [RD_CLIENTS-1:0] rd_req_addr,
    input dma_len_t [RD_CLIENTS-1:0] rd_req_len,
    output logic [RD_CLIENTS-1:0] rd_req_ready,
    output logic [RD_CLIENTS-1:0] rd_data_valid,
    output beat_t [RD_CLIENTS-1:0] rd_data,
    output logic [RD_CLIENTS-1:0][BEAT_OFS_W:0] rd_data_bytes,
    output logic [RD_CLIENTS-1:0] rd_data_last,
    output logic [RD_CLIENTS-1:0] rd_data_err,
    output logic [RD_CLIENTS-1:0][1:0] rd_data_resp,
    input logic [RD_CLIENTS-1:0] rd_data_ready,
    input logic [WR_CLIENTS-1:0] wr_req_valid,
    input addr_t [WR_CLIENTS-1:0] wr_req_addr,
    input dma_len_t [WR_CLIENTS-1:0] wr_req_len,
    output logic [WR_CLIENTS-1:0] wr_req_ready,
    input logic [WR_CLIENTS-1:0] wr_data_valid,
    input beat_t [WR_CLIENTS-1:0] wr_data,
    input logic [WR_CLIENTS-1:0] wr_data_last,
    output logic [WR_CLIENTS-1:0] wr_data_ready,
    output logic [WR_CLIENTS-1:0] wr_rsp_valid,
    output logic [WR_CLIENTS-1:0] wr_rsp_err,
    output logic [WR_CLIENTS-1:0][1:0] wr_rsp_resp,
    input logic [WR_CLIENTS-1:0] wr_rsp_ready,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  ptd_dma_rd_if rd[RD_CLIENTS] ();
  ptd_dma_wr_if wr[WR_CLIENTS] ();

  for (genvar i = 0; i < RD_CLIENTS; i++) begin : g_rd
    assign rd[i].req_valid = rd_req_valid[i];
    assign rd[i].req_addr = rd_req_addr[i];
    assign rd[i].req_len = rd_req_len[i];
    assign rd_req_ready[i] = rd[i].req_ready;
    assign rd_data_valid[i] = rd[i].data_valid;
    assign rd_data[i] = rd[i].data;
    assign rd_data_bytes[i] = rd[i].data_bytes;
    assign rd_data_last[i] = rd[i].data_last;
    assign rd_data_err[i] = rd[i].data_err;
    assign rd_data_resp[i] = rd[i].data_resp;
    assign rd[i].data_ready = rd_data_ready[i];
  end

  for (genvar i = 0; i < WR_CLIENTS; i++) begin : g_wr
    assign wr[i].req_valid = wr_req_valid[i];
    assign wr[i].req_addr = wr_req_addr[i];
    assign wr[i].req_len = wr_req_len[i];
    assign wr_req_ready[i] = wr[i].req_ready;
    assign wr[i].data_valid = wr_data_valid[i];
    assign wr[i].data = wr_data[i];
    assign wr[i].data_last = wr_data_last[i];
    assign wr_data_ready[i] = wr[i].data_ready;
    assign wr_rsp_valid[i] = wr[i].rsp_valid;
    assign wr_rsp_err[i] = wr[i].rsp_err;
    assign wr_rsp_resp[i] = wr[i].rsp_resp;
    assign wr[i].rsp_ready = wr_rsp_ready[i];
  end

  ptd_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd),
      .wr(wr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

endmodule
