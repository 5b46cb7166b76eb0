// =============================================================================
// ptd_gl_reset_tb.sv : netlist reset from unknown state
// =============================================================================

module ptd_gl_reset_tb;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  logic              clk;
  logic              rst_n;

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic              s_axil_awvalid;
  wire               s_axil_awready;
  logic [      11:0] s_axil_awaddr;
  logic [       2:0] s_axil_awprot;
  logic              s_axil_wvalid;
  wire               s_axil_wready;
  logic [      31:0] s_axil_wdata;
  logic [       3:0] s_axil_wstrb;
  wire               s_axil_bvalid;
  logic              s_axil_bready;
  wire  [       1:0] s_axil_bresp;
  logic              s_axil_arvalid;
  wire               s_axil_arready;
  logic [      11:0] s_axil_araddr;
  logic [       2:0] s_axil_arprot;
  wire               s_axil_rvalid;
  logic              s_axil_rready;
  wire  [      31:0] s_axil_rdata;
  wire  [       1:0] s_axil_rresp;

  wire               m_axi_awvalid;
  logic              m_axi_awready;
  wire  [  ID_W-1:0] m_axi_awid;
  wire  [ADDR_W-1:0] m_axi_awaddr;
  wire  [       7:0] m_axi_awlen;
  wire  [       2:0] m_axi_awsize;
  wire  [       1:0] m_axi_awburst;
  wire  [       3:0] m_axi_awcache;
  wire  [       2:0] m_axi_awprot;
  wire               m_axi_wvalid;
  logic              m_axi_wready;
  wire  [DATA_W-1:0] m_axi_wdata;
  wire  [STRB_W-1:0] m_axi_wstrb;
  wire               m_axi_wlast;
  logic              m_axi_bvalid;
  wire               m_axi_bready;
  logic [  ID_W-1:0] m_axi_bid;
  logic [       1:0] m_axi_bresp;
  wire               m_axi_arvalid;
  logic              m_axi_arready;
  wire  [  ID_W-1:0] m_axi_arid;
  wire  [ADDR_W-1:0] m_axi_araddr;
  wire  [       7:0] m_axi_arlen;
  wire  [       2:0] m_axi_arsize;
  wire  [       1:0] m_axi_arburst;
  wire  [       3:0] m_axi_arcache;
  wire  [       2:0] m_axi_arprot;
  logic              m_axi_rvalid;
  wire               m_axi_rready;
  logic [  ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [       1:0] m_axi_rresp;
  logic              m_axi_rlast;

  wire               irq;

  ptd_top u_dut (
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
  // Control outputs
  // ===========================================================================
  wire [10:0] control;

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  function automatic string control_name(int index);
    case (index)
      10:      return "s_axil_awready";
      9:       return "s_axil_wready";
      8:       return "s_axil_bvalid";
      7:       return "s_axil_arready";
      6:       return "s_axil_rvalid";
      5:       return "m_axi_awvalid";
      4:       return "m_axi_wvalid";
      3:       return "m_axi_bready";
      2:       return "m_axi_arvalid";
      1:       return "m_axi_rready";
      default: return "irq";
    endcase
  endfunction

  // Each output is reported the first time it is unknown, and the check
  // goes on to the last cycle so that every such output is listed
  logic [10:0] unknown_seen = '0;

  task automatic check_known(input string when);
    for (int index = 0; index < 11; index++) begin
      if (control[index] !== 1'b0 && control[index] !== 1'b1 && !unknown_seen[index]) begin
        unknown_seen[index] = 1'b1;
        $display("FAIL gl_reset: %s unknown %s", control_name(index), when);
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Every request input is idle and every response input ready, so a known
  // output can only come from the reset of the state behind it
  initial begin
    rst_n          = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_rready  = 1'b1;
    m_axi_awready  = 1'b1;
    m_axi_wready   = 1'b1;
    m_axi_bvalid   = 1'b0;
    m_axi_bid      = '0;
    m_axi_bresp    = '0;
    m_axi_arready  = 1'b1;
    m_axi_rvalid   = 1'b0;
    m_axi_rid      = '0;
    m_axi_rdata    = '0;
    m_axi_rresp    = '0;
    m_axi_rlast    = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) check_known("at the end of reset");
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk) check_known($sformatf("in cycle %0d after reset", cycle));
    end
    if (unknown_seen == '0) begin
      $display("PASS gl_reset");
    end else begin
      $display("FAIL gl_reset: %0d control outputs unknown", $countones(unknown_seen));
    end
    $finish;
  end

endmodule
