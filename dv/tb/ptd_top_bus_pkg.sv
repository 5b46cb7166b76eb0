// =============================================================================
// ptd_top_bus_pkg.sv : bus types of the ptd_top shell
// =============================================================================

package ptd_top_bus_pkg;

  // Copies of the ptd_pkg widths, because the netlist builds compile no RTL
  // package. The shell compares them with ptd_pkg in the RTL builds.
  // verilog_format: off
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned AXI_ID_W    = 4;
  localparam int unsigned AXI_ADDR_W  = 48;
  localparam int unsigned AXI_LEN_W   = 8;
  localparam int unsigned AXI_DATA_W  = 256;
  localparam int unsigned AXI_STRB_W  = AXI_DATA_W / 8;
  // verilog_format: on

  // ===========================================================================
  // AXI4-Lite subordinate
  // ===========================================================================
  typedef struct packed {
    logic                   awvalid;
    logic [AXIL_ADDR_W-1:0] awaddr;
    logic [2:0]             awprot;
    logic                   wvalid;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [AXIL_STRB_W-1:0] wstrb;
    logic                   bready;
    logic                   arvalid;
    logic [AXIL_ADDR_W-1:0] araddr;
    logic [2:0]             arprot;
    logic                   rready;
  } axil_req_t;

  typedef struct packed {
    logic                   awready;
    logic                   wready;
    logic                   bvalid;
    logic [1:0]             bresp;
    logic                   arready;
    logic                   rvalid;
    logic [AXIL_DATA_W-1:0] rdata;
    logic [1:0]             rresp;
  } axil_rsp_t;

  // ===========================================================================
  // AXI4 manager
  // ===========================================================================
  typedef struct packed {
    logic                  awvalid;
    logic [AXI_ID_W-1:0]   awid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [AXI_LEN_W-1:0]  awlen;
    logic [2:0]            awsize;
    logic [1:0]            awburst;
    logic [3:0]            awcache;
    logic [2:0]            awprot;
    logic                  wvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic                  wlast;
    logic                  bready;
    logic                  arvalid;
    logic [AXI_ID_W-1:0]   arid;
    logic [AXI_ADDR_W-1:0] araddr;
    logic [AXI_LEN_W-1:0]  arlen;
    logic [2:0]            arsize;
    logic [1:0]            arburst;
    logic [3:0]            arcache;
    logic [2:0]            arprot;
    logic                  rready;
  } axi_req_t;

  typedef struct packed {
    logic                  awready;
    logic                  wready;
    logic                  bvalid;
    logic [AXI_ID_W-1:0]   bid;
    logic [1:0]            bresp;
    logic                  arready;
    logic                  rvalid;
    logic [AXI_ID_W-1:0]   rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0]            rresp;
    logic                  rlast;
  } axi_rsp_t;

endpackage
