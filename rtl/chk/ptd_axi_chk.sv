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
    parameter int unsigned MAX_WRITES = 8,
    parameter int unsigned MAX_AHEAD  = 2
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
  localparam int unsigned BURST_IDX_W = $clog2(MAX_WRITES + MAX_AHEAD + 1);
  localparam int unsigned BURSTS_W = BURST_IDX_W + 1;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q  <= reads_open_q + READS_W'(ar_hs) - READS_W'(r_hs && m_axi_rlast);
      writes_open_q <= writes_open_q + WRITES_W'(aw_hs) - WRITES_W'(b_hs);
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

  // ===========================================================================
  // W bursts against AW lengths
  // ===========================================================================
  // The n-th W burst belongs to the n-th AW, and either can come first.
  // Bursts are counted modulo a range that covers both directions.
  logic [   LEN_W-1:0] aw_len_q   [1 << BURST_IDX_W];
  logic [   LEN_W-1:0] w_len_q    [1 << BURST_IDX_W];
  logic [BURSTS_W-1:0] aw_total_q;
  logic [BURSTS_W-1:0] w_total_q;
  logic [BURSTS_W-1:0] b_total_q;
  logic [   LEN_W-1:0] w_beat_q;
  logic [BURSTS_W-1:0] w_lead;
  logic [BURSTS_W-1:0] w_shown;
  logic [BURSTS_W-1:0] both_done;
  logic                aw_known;
  logic [   LEN_W-1:0] aw_len;

  assign w_lead    = w_total_q - aw_total_q;
  assign w_shown   = w_total_q + BURSTS_W'(w_beat_q != '0 || m_axi_wvalid);
  assign both_done = w_lead[BURSTS_W-1] ? w_total_q : aw_total_q;

  // Length of the current W burst, taken from AW in the cycle it arrives
  assign aw_known  = w_lead[BURSTS_W-1] || (aw_hs && w_lead == '0);
  assign aw_len    = w_lead[BURSTS_W-1] ? aw_len_q[w_total_q[BURST_IDX_W-1:0]] : m_axi_awlen;

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      aw_len_q[aw_total_q[BURST_IDX_W-1:0]] <= m_axi_awlen;
    end
    if (w_hs && m_axi_wlast) begin
      w_len_q[w_total_q[BURST_IDX_W-1:0]] <= w_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_total_q <= '0;
      w_total_q  <= '0;
      b_total_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      aw_total_q <= aw_total_q + BURSTS_W'(aw_hs);
      w_total_q  <= w_total_q + BURSTS_W'(w_hs && m_axi_wlast);
      b_total_q  <= b_total_q + BURSTS_W'(b_hs);
      if (w_hs) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  w_last :
  assert property (w_hs && aw_known |-> m_axi_wlast == (w_beat_q == aw_len))
  else $error("FAIL: WLAST %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat_q, aw_len + 1);

  w_beats :
  assert property (w_hs && !m_axi_wlast |-> LEN_W'(w_beat_q + 1'b1) < LEN_W'(MAX_BEATS))
  else $error("FAIL: W burst runs past %0d beats", MAX_BEATS);

  aw_after_w :
  assert property (aw_hs && !w_lead[BURSTS_W-1] |-> (w_lead != '0) ?
      m_axi_awlen == w_len_q[aw_total_q[BURST_IDX_W-1:0]] : w_beat_q <= m_axi_awlen)
  else $error("FAIL: AW length %0d does not match the W burst sent ahead of it", m_axi_awlen + 1);

  w_ahead_limit :
  assert property (!w_lead[BURSTS_W-1] |-> w_shown - aw_total_q <= BURSTS_W'(MAX_AHEAD))
  else $error("FAIL: %0d W bursts ahead of their AW", w_shown - aw_total_q);

  b_expected :
  assert property (m_axi_bvalid |-> both_done != b_total_q)
  else $error("FAIL: B response before both AW and the last W beat");

endmodule
