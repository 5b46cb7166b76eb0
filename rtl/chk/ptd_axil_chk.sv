// =============================================================================
// ptd_axil_chk.sv : AXI4-Lite subordinate protocol checker
// =============================================================================

module ptd_axil_chk
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   awvalid,
    input logic                   awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_STRB_W-1:0] wstrb,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic                   rvalid,
    input logic                   rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [            1:0] rresp
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !bvalid && !arready && !rvalid);

  // ===========================================================================
  // Manager side
  // ===========================================================================
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ));
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  // ===========================================================================
  // Subordinate side
  // ===========================================================================
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));
  b_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> bresp == RESP_OKAY || bresp == RESP_SLVERR);
  r_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> rresp == RESP_OKAY || rresp == RESP_SLVERR);

  // ===========================================================================
  // One read and one write at a time
  // ===========================================================================
  // Each counter holds the transfers accepted on its channel and not yet
  // answered on B or R.
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;
  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;
  logic       ar_fire;
  logic       r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(aw_fire) - 2'(b_fire);
      w_open  <= w_open + 2'(w_fire) - 2'(b_fire);
      ar_open <= ar_open + 2'(ar_fire) - 2'(r_fire);
    end
  end

  one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_open == '0);
  one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_open == '0);
  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_open == '0);
  b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_open == 2'd1 && w_open == 2'd1);
  r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open == 2'd1);

endmodule

bind ptd_csr ptd_axil_chk u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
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
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp)
);
