// =============================================================================
// ptd_axi_chk.sv : AXI4 manager port rules
// =============================================================================

module ptd_axi_chk #(
    parameter int unsigned ID_W       = 4,
    parameter int unsigned ADDR_W     = 48,
    parameter int unsigned DATA_W     = 256,
    parameter int unsigned LEN_W      = 8,
    parameter int unsigned MAX_BEATS  = 32,
    parameter int unsigned MAX_READS  = 8,
    parameter int unsigned MAX_WRITES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [    ID_W-1:0] m_axi_awid,
    input logic [  ADDR_W-1:0] m_axi_awaddr,
    input logic [   LEN_W-1:0] m_axi_awlen,
    input logic [         2:0] m_axi_awsize,
    input logic [         1:0] m_axi_awburst,
    input logic [         3:0] m_axi_awcache,
    input logic [         2:0] m_axi_awprot,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [  DATA_W-1:0] m_axi_wdata,
    input logic [DATA_W/8-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [    ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [    ID_W-1:0] m_axi_arid,
    input logic [  ADDR_W-1:0] m_axi_araddr,
    input logic [   LEN_W-1:0] m_axi_arlen,
    input logic [         2:0] m_axi_arsize,
    input logic [         1:0] m_axi_arburst,
    input logic [         3:0] m_axi_arcache,
    input logic [         2:0] m_axi_arprot,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic [    ID_W-1:0] m_axi_rid,
    input logic [  DATA_W-1:0] m_axi_rdata,
    input logic [         1:0] m_axi_rresp,
    input logic                m_axi_rlast
);

  localparam int unsigned SIZE = $clog2(DATA_W / 8);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PAGE_BYTES = 1 << PAGE_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE = 4'b0011;
  localparam int unsigned READS_W = $clog2(MAX_READS + 2);
  localparam int unsigned WRITES_W = $clog2(MAX_WRITES + 2);
  localparam int unsigned SLOT_W = $clog2(MAX_WRITES);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic r_hs;
  logic b_hs;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs  = m_axi_wvalid && m_axi_wready;
  assign r_hs  = m_axi_rvalid && m_axi_rready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;

  // ===========================================================================
  // Valid held with stable payload
  // ===========================================================================
  ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                  m_axi_arcache, m_axi_arprot}
  ))
  else $error("FAIL: AR changed before its handshake");

  aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                  m_axi_awcache, m_axi_awprot}
  ))
  else $error("FAIL: AW changed before its handshake");

  w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("FAIL: W changed before its handshake");

  r_hold :
  assert property (m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else $error("FAIL: R changed before its handshake");

  b_hold :
  assert property (m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else $error("FAIL: B changed before its handshake");

  // ===========================================================================
  // Burst form
  // ===========================================================================
  ar_form :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'(SIZE) && m_axi_arburst == BURST_INCR
      && m_axi_arlen < LEN_W'(MAX_BEATS) && m_axi_arcache == CACHE && m_axi_arprot == 3'b000
      && m_axi_araddr[SIZE-1:0] == '0)
  else $error("FAIL: AR burst form (len %0d addr %h)", m_axi_arlen, m_axi_araddr);

  aw_form :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'(SIZE) && m_axi_awburst == BURST_INCR
      && m_axi_awlen < LEN_W'(MAX_BEATS) && m_axi_awcache == CACHE && m_axi_awprot == 3'b000
      && m_axi_awaddr[SIZE-1:0] == '0)
  else $error("FAIL: AW burst form (len %0d addr %h)", m_axi_awlen, m_axi_awaddr);

  ar_page :
  assert property (m_axi_arvalid |-> (PAGE_W + 1)'(m_axi_araddr[PAGE_W-1:0])
      + (((PAGE_W + 1)'(m_axi_arlen) + 1'b1) << SIZE) <= (PAGE_W + 1)'(PAGE_BYTES))
  else $error("FAIL: AR crosses 4 KiB (addr %h len %0d)", m_axi_araddr, m_axi_arlen);

  aw_page :
  assert property (m_axi_awvalid |-> (PAGE_W + 1)'(m_axi_awaddr[PAGE_W-1:0])
      + (((PAGE_W + 1)'(m_axi_awlen) + 1'b1) << SIZE) <= (PAGE_W + 1)'(PAGE_BYTES))
  else $error("FAIL: AW crosses 4 KiB (addr %h len %0d)", m_axi_awaddr, m_axi_awlen);

  // ===========================================================================
  // Reset
  // ===========================================================================
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid
      && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
  else $error("FAIL: AXI valid or ready asserted in reset");

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================
  logic [ READS_W-1:0] reads_open_q;
  logic [WRITES_W-1:0] writes_open_q;
  logic [WRITES_W-1:0] w_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
      w_done_q      <= '0;
    end else begin
      reads_open_q  <= reads_open_q + READS_W'(ar_hs) - READS_W'(r_hs && m_axi_rlast);
      writes_open_q <= writes_open_q + WRITES_W'(aw_hs) - WRITES_W'(b_hs);
      w_done_q      <= w_done_q + WRITES_W'(w_hs && m_axi_wlast) - WRITES_W'(b_hs);
    end
  end

  reads_limit :
  assert property (reads_open_q <= READS_W'(MAX_READS))
  else $error("FAIL: %0d read bursts outstanding", reads_open_q);

  writes_limit :
  assert property (writes_open_q <= WRITES_W'(MAX_WRITES))
  else $error("FAIL: %0d write bursts outstanding", writes_open_q);

  r_expected :
  assert property (m_axi_rvalid |-> reads_open_q != '0)
  else $error("FAIL: R beat with no read burst open");

  b_expected :
  assert property (m_axi_bvalid |-> w_done_q != '0)
  else $error("FAIL: B response before the last W beat");

  // ===========================================================================
  // W beats against AW lengths
  // ===========================================================================
  // W data of this manager never runs ahead of its AW.
  logic [LEN_W-1:0] aw_len_q[MAX_WRITES];
  logic [SLOT_W-1:0] aw_slot_q;
  logic [SLOT_W-1:0] w_slot_q;
  logic [LEN_W-1:0] w_beat_q;
  logic [WRITES_W-1:0] w_ahead_q;

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      aw_len_q[aw_slot_q] <= m_axi_awlen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_slot_q <= '0;
      w_slot_q  <= '0;
      w_beat_q  <= '0;
      w_ahead_q <= '0;
    end else begin
      if (aw_hs) begin
        aw_slot_q <= aw_slot_q + 1'b1;
      end
      if (w_hs) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast) begin
          w_slot_q <= w_slot_q + 1'b1;
        end
      end
      w_ahead_q <= w_ahead_q + WRITES_W'(aw_hs) - WRITES_W'(w_hs && m_axi_wlast);
    end
  end

  w_after_aw :
  assert property (m_axi_wvalid |-> w_ahead_q != '0)
  else $error("FAIL: W beat without an accepted AW");

  w_last :
  assert property (w_hs && w_ahead_q != '0 |-> m_axi_wlast == (w_beat_q == aw_len_q[w_slot_q]))
  else $error("FAIL: WLAST on beat %0d of a %0d-beat burst", w_beat_q, aw_len_q[w_slot_q] + 1);

endmodule
