// =============================================================================
// ptd_tb_top.sv : top-level testbench of ptd_top
// =============================================================================

module ptd_tb_top
  import ptd_tb_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
);

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;

  localparam int unsigned RESET_CYCLES = 16;
  localparam longint unsigned WATCHDOG_DEFAULT = 64'd50_000_000;

  logic              clk;
  logic              rst_n;

  // ===========================================================================
  // Bus wires
  // ===========================================================================
  logic              s_axil_awvalid;
  logic              s_axil_awready;
  logic [      11:0] s_axil_awaddr;
  logic [       2:0] s_axil_awprot;
  logic              s_axil_wvalid;
  logic              s_axil_wready;
  logic [      31:0] s_axil_wdata;
  logic [       3:0] s_axil_wstrb;
  logic              s_axil_bvalid;
  logic              s_axil_bready;
  logic [       1:0] s_axil_bresp;
  logic              s_axil_arvalid;
  logic              s_axil_arready;
  logic [      11:0] s_axil_araddr;
  logic [       2:0] s_axil_arprot;
  logic              s_axil_rvalid;
  logic              s_axil_rready;
  logic [      31:0] s_axil_rdata;
  logic [       1:0] s_axil_rresp;

  logic              m_axi_awvalid;
  logic              m_axi_awready;
  logic [  ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [       7:0] m_axi_awlen;
  logic [       2:0] m_axi_awsize;
  logic [       1:0] m_axi_awburst;
  logic [       3:0] m_axi_awcache;
  logic [       2:0] m_axi_awprot;
  logic              m_axi_wvalid;
  logic              m_axi_wready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic              m_axi_wlast;
  logic              m_axi_bvalid;
  logic              m_axi_bready;
  logic [  ID_W-1:0] m_axi_bid;
  logic [       1:0] m_axi_bresp;
  logic              m_axi_arvalid;
  logic              m_axi_arready;
  logic [  ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [       7:0] m_axi_arlen;
  logic [       2:0] m_axi_arsize;
  logic [       1:0] m_axi_arburst;
  logic [       3:0] m_axi_arcache;
  logic [       2:0] m_axi_arprot;
  logic              m_axi_rvalid;
  logic              m_axi_rready;
  logic [  ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [       1:0] m_axi_rresp;
  logic              m_axi_rlast;

  logic              irq;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  ptd_top #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  ptd_axi_mem_bfm #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  ptd_axi_mgr_chk #(
      .ID_W       (ID_W),
      .ADDR_W     (ADDR_W),
      .DATA_W     (DATA_W),
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wstrb  (m_axi_wstrb),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  ptd_axi_mem_chk #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_mem_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  ptd_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  ptd_irq_monitor u_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  ptd_irq_checker #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_irq_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rresp   (m_axi_rresp),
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
        if (s_axil_awready || s_axil_wready || s_axil_arready) fail("AXI4-Lite ready in reset");
        if (s_axil_bvalid || s_axil_rvalid) fail("AXI4-Lite valid in reset");
        if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid) fail("AXI4 valid in reset");
      end else if ($isunknown(
              {
                s_axil_awready,
                s_axil_wready,
                s_axil_arready,
                s_axil_bvalid,
                s_axil_rvalid,
                m_axi_awvalid,
                m_axi_wvalid,
                m_axi_arvalid,
                m_axi_bready,
                m_axi_rready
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

    u_axi_chk.finish_check();
    if (u_mem.unused_faults() != "") fail(u_mem.unused_faults());
    u_irq_check.finish();
    u_mem.report();
    u_mem_chk.report();
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
