// =============================================================================
// ptd_dma.sv : AXI4 DMA manager for the read and write clients
// =============================================================================

module ptd_dma
  import ptd_pkg::*;
#(
    // Write clients whose later transfers stop after a failed response
    parameter logic [WR_CLIENTS-1:0] WR_STOP = WR_CLIENTS'(1) << WR_CPL
) (
    input logic clk,
    input logic rst_n,

    ptd_dma_rd_if.dma rd[RD_CLIENTS],
    // A write client pushes every beat up to data_last, even after its
    // transfer has failed. Those beats are discarded and rsp follows them.
    ptd_dma_wr_if.dma wr[WR_CLIENTS],

    // AXI4 manager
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
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast
);

  localparam int unsigned MAX_BURSTS = 8;

  // ===========================================================================
  // Client ports
  // ===========================================================================
  logic     [RD_CLIENTS-1:0]               rd_req_valid;
  logic     [RD_CLIENTS-1:0]               rd_req_ready;
  addr_t    [RD_CLIENTS-1:0]               rd_req_addr;
  dma_len_t [RD_CLIENTS-1:0]               rd_req_len;
  logic     [RD_CLIENTS-1:0]               rd_data_valid;
  logic     [RD_CLIENTS-1:0]               rd_data_ready;
  beat_t    [RD_CLIENTS-1:0]               rd_data;
  logic     [RD_CLIENTS-1:0][BEAT_OFS_W:0] rd_data_bytes;
  logic     [RD_CLIENTS-1:0]               rd_data_last;
  logic     [RD_CLIENTS-1:0]               rd_data_err;
  logic     [RD_CLIENTS-1:0][         1:0] rd_data_resp;

  logic     [WR_CLIENTS-1:0]               wr_req_valid;
  logic     [WR_CLIENTS-1:0]               wr_req_ready;
  addr_t    [WR_CLIENTS-1:0]               wr_req_addr;
  dma_len_t [WR_CLIENTS-1:0]               wr_req_len;
  logic     [WR_CLIENTS-1:0]               wr_data_valid;
  logic     [WR_CLIENTS-1:0]               wr_data_ready;
  beat_t    [WR_CLIENTS-1:0]               wr_data;
  logic     [WR_CLIENTS-1:0]               wr_data_last;
  logic     [WR_CLIENTS-1:0]               wr_rsp_valid;
  logic     [WR_CLIENTS-1:0]               wr_rsp_ready;
  logic     [WR_CLIENTS-1:0]               wr_rsp_err;
  logic     [WR_CLIENTS-1:0][         1:0] wr_rsp_resp;

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_port
    assign rd_req_valid[c]  = rd[c].req_valid;
    assign rd_req_addr[c]   = rd[c].req_addr;
    assign rd_req_len[c]    = rd[c].req_len;
    assign rd_data_ready[c] = rd[c].data_ready;
    assign rd[c].req_ready  = rd_req_ready[c];
    assign rd[c].data_valid = rd_data_valid[c];
    assign rd[c].data       = rd_data[c];
    assign rd[c].data_bytes = rd_data_bytes[c];
    assign rd[c].data_last  = rd_data_last[c];
    assign rd[c].data_err   = rd_data_err[c];
    assign rd[c].data_resp  = rd_data_resp[c];
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_port
    assign wr_req_valid[c]  = wr[c].req_valid;
    assign wr_req_addr[c]   = wr[c].req_addr;
    assign wr_req_len[c]    = wr[c].req_len;
    assign wr_data_valid[c] = wr[c].data_valid;
    assign wr_data[c]       = wr[c].data;
    assign wr_data_last[c]  = wr[c].data_last;
    assign wr_rsp_ready[c]  = wr[c].rsp_ready;
    assign wr[c].req_ready  = wr_req_ready[c];
    assign wr[c].data_ready = wr_data_ready[c];
    assign wr[c].rsp_valid  = wr_rsp_valid[c];
    assign wr[c].rsp_err    = wr_rsp_err[c];
    assign wr[c].rsp_resp   = wr_rsp_resp[c];
  end

  // ===========================================================================
  // Read engine
  // ===========================================================================
  ptd_dma_rd #(
      .MAX_BURSTS(MAX_BURSTS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rd_req_valid),
      .req_ready    (rd_req_ready),
      .req_addr     (rd_req_addr),
      .req_len      (rd_req_len),
      .data_valid   (rd_data_valid),
      .data_ready   (rd_data_ready),
      .data         (rd_data),
      .data_bytes   (rd_data_bytes),
      .data_last    (rd_data_last),
      .data_err     (rd_data_err),
      .data_resp    (rd_data_resp),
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

  // ===========================================================================
  // Write engine
  // ===========================================================================
  ptd_dma_wr #(
      .MAX_BURSTS(MAX_BURSTS),
      .STOP      (WR_STOP)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (wr_req_valid),
      .req_ready    (wr_req_ready),
      .req_addr     (wr_req_addr),
      .req_len      (wr_req_len),
      .data_valid   (wr_data_valid),
      .data_ready   (wr_data_ready),
      .data         (wr_data),
      .data_last    (wr_data_last),
      .rsp_valid    (wr_rsp_valid),
      .rsp_ready    (wr_rsp_ready),
      .rsp_err      (wr_rsp_err),
      .rsp_resp     (wr_rsp_resp),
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
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
