// =============================================================================
// ptd_top_shell.sv : ptd_top with its buses as structures
// =============================================================================

module ptd_top_shell
  import ptd_top_bus_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input  logic      clk,
    input  logic      rst_n,
    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    output axi_req_t  m_axi_req,
    input  axi_rsp_t  m_axi_rsp,
    output logic      irq
);

`ifndef PTD_NETLIST
  // Bus widths
  if (AXIL_ADDR_W != ptd_pkg::AXIL_ADDR_W || AXIL_DATA_W != ptd_pkg::AXIL_DATA_W
      || AXI_ID_W != ptd_pkg::AXI_ID_W || AXI_ADDR_W != ptd_pkg::ADDR_W
      || AXI_LEN_W != ptd_pkg::AXI_LEN_W || AXI_DATA_W != ptd_pkg::AXI_DATA_W) begin : g_width
    $error("ptd_top_bus_pkg widths differ from ptd_pkg");
  end
`endif

  // A synthesized ptd_top has no parameters, and Icarus stops on an override
  // of one that is missing, so the netlist builds define PTD_NETLIST.
  ptd_top #(
`ifndef PTD_NETLIST
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
`endif
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_req.awvalid),
      .s_axil_awready(s_axil_rsp.awready),
      .s_axil_awaddr (s_axil_req.awaddr),
      .s_axil_awprot (s_axil_req.awprot),
      .s_axil_wvalid (s_axil_req.wvalid),
      .s_axil_wready (s_axil_rsp.wready),
      .s_axil_wdata  (s_axil_req.wdata),
      .s_axil_wstrb  (s_axil_req.wstrb),
      .s_axil_bvalid (s_axil_rsp.bvalid),
      .s_axil_bready (s_axil_req.bready),
      .s_axil_bresp  (s_axil_rsp.bresp),
      .s_axil_arvalid(s_axil_req.arvalid),
      .s_axil_arready(s_axil_rsp.arready),
      .s_axil_araddr (s_axil_req.araddr),
      .s_axil_arprot (s_axil_req.arprot),
      .s_axil_rvalid (s_axil_rsp.rvalid),
      .s_axil_rready (s_axil_req.rready),
      .s_axil_rdata  (s_axil_rsp.rdata),
      .s_axil_rresp  (s_axil_rsp.rresp),
      .m_axi_awvalid (m_axi_req.awvalid),
      .m_axi_awready (m_axi_rsp.awready),
      .m_axi_awid    (m_axi_req.awid),
      .m_axi_awaddr  (m_axi_req.awaddr),
      .m_axi_awlen   (m_axi_req.awlen),
      .m_axi_awsize  (m_axi_req.awsize),
      .m_axi_awburst (m_axi_req.awburst),
      .m_axi_awcache (m_axi_req.awcache),
      .m_axi_awprot  (m_axi_req.awprot),
      .m_axi_wvalid  (m_axi_req.wvalid),
      .m_axi_wready  (m_axi_rsp.wready),
      .m_axi_wdata   (m_axi_req.wdata),
      .m_axi_wstrb   (m_axi_req.wstrb),
      .m_axi_wlast   (m_axi_req.wlast),
      .m_axi_bvalid  (m_axi_rsp.bvalid),
      .m_axi_bready  (m_axi_req.bready),
      .m_axi_bid     (m_axi_rsp.bid),
      .m_axi_bresp   (m_axi_rsp.bresp),
      .m_axi_arvalid (m_axi_req.arvalid),
      .m_axi_arready (m_axi_rsp.arready),
      .m_axi_arid    (m_axi_req.arid),
      .m_axi_araddr  (m_axi_req.araddr),
      .m_axi_arlen   (m_axi_req.arlen),
      .m_axi_arsize  (m_axi_req.arsize),
      .m_axi_arburst (m_axi_req.arburst),
      .m_axi_arcache (m_axi_req.arcache),
      .m_axi_arprot  (m_axi_req.arprot),
      .m_axi_rvalid  (m_axi_rsp.rvalid),
      .m_axi_rready  (m_axi_req.rready),
      .m_axi_rid     (m_axi_rsp.rid),
      .m_axi_rdata   (m_axi_rsp.rdata),
      .m_axi_rresp   (m_axi_rsp.rresp),
      .m_axi_rlast   (m_axi_rsp.rlast),
      .irq           (irq)
  );

endmodule
