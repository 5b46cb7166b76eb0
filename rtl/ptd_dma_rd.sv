// =============================================================================
// ptd_dma_rd.sv : DMA read engine, AR issue and R realignment
// =============================================================================

module ptd_dma_rd
  import ptd_pkg::*;
#(
    parameter int unsigned MAX_BURSTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Clients
    input  logic     [RD_CLIENTS-1:0]               req_valid,
    output logic     [RD_CLIENTS-1:0]               req_ready,
    input  addr_t    [RD_CLIENTS-1:0]               req_addr,
    input  dma_len_t [RD_CLIENTS-1:0]               req_len,
    output logic     [RD_CLIENTS-1:0]               data_valid,
    input  logic     [RD_CLIENTS-1:0]               data_ready,
    output beat_t    [RD_CLIENTS-1:0]               data,
    output logic     [RD_CLIENTS-1:0][BEAT_OFS_W:0] data_bytes,
    output logic     [RD_CLIENTS-1:0]               data_last,
    output logic     [RD_CLIENTS-1:0]               data_err,
    output logic     [RD_CLIENTS-1:0][         1:0] data_resp,

    // AXI4 read address and data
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

  localparam int unsigned OPEN_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned AR_COUNT_W = $clog2(AR_DEPTH + 1);
  localparam int unsigned CLIENT_W = $clog2(RD_CLIENTS);

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } ar_entry_t;

  // ===========================================================================
  // Per-client channels
  // ===========================================================================
  logic  [RD_CLIENTS-1:0]                 issue_valid;
  addr_t [RD_CLIENTS-1:0]                 issue_addr;
  logic  [RD_CLIENTS-1:0][ AXI_LEN_W-1:0] issue_len;
  logic  [RD_CLIENTS-1:0]                 grant;
  logic  [RD_CLIENTS-1:0]                 beat_valid;
  logic  [RD_CLIENTS-1:0]                 beat_keep;
  logic  [RD_CLIENTS-1:0][BEAT_OFS_W-1:0] beat_shift;
  logic  [RD_CLIENTS-1:0]                 store_hit;

  logic                                   in_valid_q;
  logic  [  AXI_ID_W-1:0]                 in_id_q;
  beat_t                                  in_data_q;
  logic  [           1:0]                 in_resp_q;
  logic                                   in_last_q;

  logic                                   rotate_valid_q;
  logic  [  CLIENT_W-1:0]                 rotate_client_q;
  beat_t                                  rotate_data_q;
  logic  [BEAT_OFS_W-1:0]                 rotate_shift_q;

  logic                                   store_valid_q;
  logic  [  CLIENT_W-1:0]                 store_client_q;
  beat_t                                  store_data_q;

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client
    assign beat_valid[c] = in_valid_q && (in_id_q == AXI_ID_W'(c));
    assign store_hit[c]  = store_valid_q && (store_client_q == CLIENT_W'(c));

    ptd_dma_rd_client #(
        .BUF_BEATS (dma_rd_buf_beats(c)),
        .SLOTS     (dma_rd_slots(c)),
        .OUT_DEPTH (3),
        .MAX_BURSTS(MAX_BURSTS)
    ) u_client (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (req_valid[c]),
        .req_ready  (req_ready[c]),
        .req_addr   (req_addr[c]),
        .req_len    (req_len[c]),
        .data_valid (data_valid[c]),
        .data_ready (data_ready[c]),
        .data       (data[c]),
        .data_bytes (data_bytes[c]),
        .data_last  (data_last[c]),
        .data_err   (data_err[c]),
        .data_resp  (data_resp[c]),
        .issue_valid(issue_valid[c]),
        .issue_addr (issue_addr[c]),
        .issue_len  (issue_len[c]),
        .issue_grant(grant[c]),
        .beat_valid (beat_valid[c]),
        .beat_resp  (in_resp_q),
        .beat_last  (in_last_q),
        .beat_keep  (beat_keep[c]),
        .beat_shift (beat_shift[c]),
        .store_valid(store_hit[c]),
        .store_data (store_data_q)
    );
  end

  // ===========================================================================
  // Burst arbitration and AR queue
  // ===========================================================================
  logic      [    OPEN_W-1:0] open_q;
  logic      [AR_COUNT_W-1:0] ar_count;
  logic                       ar_empty;
  logic                       ar_pop;
  logic                       burst_done;
  ar_entry_t                  ar_push_data;
  ar_entry_t                  ar_head;

  ptd_dma_arb #(
      .CLIENTS(RD_CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(issue_valid),
      .enable ((ar_count < AR_COUNT_W'(AR_DEPTH)) && (open_q < OPEN_W'(MAX_BURSTS))),
      .grant  (grant)
  );

  always_comb begin
    ar_push_data = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (grant[c]) begin
        ar_push_data = '{id: AXI_ID_W'(c), addr: issue_addr[c], len: issue_len[c]};
      end
    end
  end

  ptd_dma_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant != '0),
      .push_data(ar_push_data),
      .pop      (ar_pop),
      .head     (ar_head),
      .empty    (ar_empty),
      .count    (ar_count)
  );

  // Valid and ready are gated by rst_n because the queue state is unknown
  // until the first reset edge.
  assign m_axi_arvalid = rst_n && !ar_empty;
  assign m_axi_arid    = ar_head.id;
  assign m_axi_araddr  = ar_head.addr;
  assign m_axi_arlen   = ar_head.len;
  assign m_axi_arsize  = 3'(BEAT_OFS_W);
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign ar_pop        = m_axi_arvalid && m_axi_arready;

  // A burst stays open from its grant to its last beat
  assign burst_done    = in_valid_q && in_last_q && (in_id_q < AXI_ID_W'(RD_CLIENTS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(grant != '0) - OPEN_W'(burst_done);
    end
  end

  // ===========================================================================
  // R input
  // ===========================================================================
  // Every read burst has buffer room reserved, so RREADY stays high.
  logic rready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q   <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      in_valid_q <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      in_id_q   <= m_axi_rid;
      in_data_q <= m_axi_rdata;
      in_resp_q <= m_axi_rresp;
      in_last_q <= m_axi_rlast;
    end
  end

  assign m_axi_rready = rst_n && rready_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================
  logic                  lookup_keep;
  logic [BEAT_OFS_W-1:0] lookup_shift;

  always_comb begin
    lookup_keep  = 1'b0;
    lookup_shift = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (beat_valid[c]) begin
        lookup_keep  = beat_keep[c];
        lookup_shift = beat_shift[c];
      end
    end
  end

  // Dropped beats stop here, and their clients count them on their own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_valid_q <= 1'b0;
    end else begin
      rotate_valid_q <= (beat_valid != '0) && lookup_keep;
    end
  end

  always_ff @(posedge clk) begin
    rotate_client_q <= CLIENT_W'(in_id_q);
    rotate_data_q   <= in_data_q;
    rotate_shift_q  <= lookup_shift;
  end

  // ===========================================================================
  // Rotate
  // ===========================================================================
  // Memory lane (j + offset) mod 32 moves to lane j
  function automatic beat_t rotate_down(beat_t value, logic [BEAT_OFS_W-1:0] lanes);
    return AXI_DATA_W'({value, value} >> {lanes, 3'b000});
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= rotate_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    store_client_q <= rotate_client_q;
    store_data_q   <= rotate_down(rotate_data_q, rotate_shift_q);
  end

endmodule
