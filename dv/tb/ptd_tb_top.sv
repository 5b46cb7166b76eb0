// =============================================================================
// ptd_tb_top.sv : top-level testbench of ptd_top
// =============================================================================

module ptd_tb_top
  import ptd_tb_pkg::*;
  import ptd_top_bus_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
);

  localparam int unsigned RESET_CYCLES = 16;
  localparam longint unsigned WATCHDOG_DEFAULT = 64'd50_000_000;

  logic      clk;
  logic      rst_n;

  axil_req_t s_axil_req;
  axil_rsp_t s_axil_rsp;
  axi_req_t  m_axi_req;
  axi_rsp_t  m_axi_rsp;
  logic      irq;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  ptd_top_shell #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_shell (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .m_axi_req (m_axi_req),
      .m_axi_rsp (m_axi_rsp),
      .irq       (irq)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  ptd_axi_mem_bfm #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_req.awvalid),
      .awready(m_axi_rsp.awready),
      .awid   (m_axi_req.awid),
      .awaddr (m_axi_req.awaddr),
      .awlen  (m_axi_req.awlen),
      .awsize (m_axi_req.awsize),
      .awburst(m_axi_req.awburst),
      .awcache(m_axi_req.awcache),
      .awprot (m_axi_req.awprot),
      .wvalid (m_axi_req.wvalid),
      .wready (m_axi_rsp.wready),
      .wdata  (m_axi_req.wdata),
      .wstrb  (m_axi_req.wstrb),
      .wlast  (m_axi_req.wlast),
      .bvalid (m_axi_rsp.bvalid),
      .bready (m_axi_req.bready),
      .bid    (m_axi_rsp.bid),
      .bresp  (m_axi_rsp.bresp),
      .arvalid(m_axi_req.arvalid),
      .arready(m_axi_rsp.arready),
      .arid   (m_axi_req.arid),
      .araddr (m_axi_req.araddr),
      .arlen  (m_axi_req.arlen),
      .arsize (m_axi_req.arsize),
      .arburst(m_axi_req.arburst),
      .arcache(m_axi_req.arcache),
      .arprot (m_axi_req.arprot),
      .rvalid (m_axi_rsp.rvalid),
      .rready (m_axi_req.rready),
      .rid    (m_axi_rsp.rid),
      .rdata  (m_axi_rsp.rdata),
      .rresp  (m_axi_rsp.rresp),
      .rlast  (m_axi_rsp.rlast)
  );

  ptd_axi_mgr_chk #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_axi_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (m_axi_req),
      .rsp  (m_axi_rsp)
  );

  ptd_axi_mem_chk u_mem_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (m_axi_req),
      .rsp  (m_axi_rsp)
  );

  ptd_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_req.awvalid),
      .awready(s_axil_rsp.awready),
      .awaddr (s_axil_req.awaddr),
      .awprot (s_axil_req.awprot),
      .wvalid (s_axil_req.wvalid),
      .wready (s_axil_rsp.wready),
      .wdata  (s_axil_req.wdata),
      .wstrb  (s_axil_req.wstrb),
      .bvalid (s_axil_rsp.bvalid),
      .bready (s_axil_req.bready),
      .bresp  (s_axil_rsp.bresp),
      .arvalid(s_axil_req.arvalid),
      .arready(s_axil_rsp.arready),
      .araddr (s_axil_req.araddr),
      .arprot (s_axil_req.arprot),
      .rvalid (s_axil_rsp.rvalid),
      .rready (s_axil_req.rready),
      .rdata  (s_axil_rsp.rdata),
      .rresp  (s_axil_rsp.rresp)
  );

  ptd_irq_monitor u_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  ptd_irq_checker #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W)
  ) u_irq_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_req.awvalid),
      .s_axil_awready(s_axil_rsp.awready),
      .s_axil_awaddr (s_axil_req.awaddr),
      .s_axil_wvalid (s_axil_req.wvalid),
      .s_axil_wready (s_axil_rsp.wready),
      .s_axil_wdata  (s_axil_req.wdata),
      .s_axil_wstrb  (s_axil_req.wstrb),
      .s_axil_bvalid (s_axil_rsp.bvalid),
      .s_axil_arvalid(s_axil_req.arvalid),
      .s_axil_arready(s_axil_rsp.arready),
      .s_axil_araddr (s_axil_req.araddr),
      .s_axil_rvalid (s_axil_rsp.rvalid),
      .s_axil_rready (s_axil_req.rready),
      .s_axil_rdata  (s_axil_rsp.rdata),
      .m_axi_awvalid (m_axi_req.awvalid),
      .m_axi_awready (m_axi_rsp.awready),
      .m_axi_awid    (m_axi_req.awid),
      .m_axi_awaddr  (m_axi_req.awaddr),
      .m_axi_awlen   (m_axi_req.awlen),
      .m_axi_bvalid  (m_axi_rsp.bvalid),
      .m_axi_bready  (m_axi_req.bready),
      .m_axi_bid     (m_axi_rsp.bid),
      .m_axi_bresp   (m_axi_rsp.bresp),
      .m_axi_arvalid (m_axi_req.arvalid),
      .m_axi_arready (m_axi_rsp.arready),
      .m_axi_arid    (m_axi_req.arid),
      .m_axi_arlen   (m_axi_req.arlen),
      .m_axi_rvalid  (m_axi_rsp.rvalid),
      .m_axi_rready  (m_axi_req.rready),
      .m_axi_rid     (m_axi_rsp.rid),
      .m_axi_rresp   (m_axi_rsp.rresp),
      .irq           (irq)
  );

  // ===========================================================================
  // Software side
  // ===========================================================================
  ptd_tb_driver u_drv (.clk(clk));

  ptd_tb_case u_case (.clk(clk));

  ptd_tb_tests #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_tests (
      .clk(clk)
  );

  ptd_tb_bounds #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_bounds (
      .clk(clk)
  );

  // ===========================================================================
  // Clock, cycle count and watchdog
  // ===========================================================================
  // The count is written with a nonblocking assignment, so every process of
  // an edge reads the same value, the number of edges before it.
  longint unsigned watchdog;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    watchdog = WATCHDOG_DEFAULT;
    void'($value$plusargs("watchdog=%d", watchdog));
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle >= watchdog) fail($sformatf("watchdog expired after %0d cycles", watchdog));
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  // No port may take a transfer while rst_n is low, so ready and valid
  // outputs are checked in every cycle of reset, including the first.
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (s_axil_rsp.awready || s_axil_rsp.wready || s_axil_rsp.arready)
          fail("AXI4-Lite ready in reset");
        if (s_axil_rsp.bvalid || s_axil_rsp.rvalid) fail("AXI4-Lite valid in reset");
        if (m_axi_req.awvalid || m_axi_req.wvalid || m_axi_req.arvalid) fail("AXI4 valid in reset");
      end else if ($isunknown(
              {
                s_axil_rsp.awready,
                s_axil_rsp.wready,
                s_axil_rsp.arready,
                s_axil_rsp.bvalid,
                s_axil_rsp.rvalid,
                m_axi_req.awvalid,
                m_axi_req.wvalid,
                m_axi_req.arvalid,
                m_axi_req.bready,
                m_axi_req.rready
              }
          )) begin
        fail("handshake output unknown");
      end
    end
  end

  // Asserts rst_n from the next edge for the given number of cycles
  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  string       case_dir;
  string       seed_name;
  string       directed;
  int unsigned seed;

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    seed_name = test_name;
    void'($value$plusargs("seed_name=%s", seed_name));
    seed = hash_name(seed_name);
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    note($sformatf(
         "test %s, seed %s (%0d), build %0d%0d%0d%0d",
         test_name,
         seed_name,
         seed,
         ENCODER_EN,
         HARQ_EN,
         TABLE_EN,
         SOFT_OUT_EN
         ));

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A run that names a directed test reads its case directory itself
    directed = test_name;
    void'($value$plusargs("directed=%s", directed));
    if ($value$plusargs("case=%s", case_dir) && directed == test_name) u_case.run(case_dir);
    else if (u_bounds.known(directed)) u_bounds.run(directed);
    else u_tests.run(directed);
    if ($test$plusargs("check_job_xfers")) u_tests.check_job_transfers();

    u_axil.finish();
    u_axi_chk.finish_check();
    if (u_mem.unused_faults() != "") fail(u_mem.unused_faults());
    u_irq_check.finish();
    u_mem.report();
    u_mem_chk.report();
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
