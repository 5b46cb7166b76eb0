// =============================================================================
// ptd_dma_tb.sv : DMA unit testbench top and test program
// =============================================================================

// WR_STOP selects the write clients that stop after a failed response. The
// build with the stop of the completion client runs only the stop phase and
// the phase of writes held behind a failed one.
module ptd_dma_tb
  import ptd_pkg::*;
  import ptd_dma_tb_pkg::*;
#(
    parameter logic [WR_CLIENTS-1:0] WR_STOP = '0
);

  localparam u64 WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned PHASE_CYCLES = 1_000_000;
  localparam int unsigned BULK_BYTES = 30_000;
  localparam int unsigned RATE_BYTES = 18_444;
  localparam int unsigned MAX_BYTES = (1 << DMA_LEN_W) - 1;
  localparam int unsigned FIXED_LATENCY = 200;
  localparam real MIN_RATE = 0.95;
  localparam real WR_MIN_RATE = 0.9;
  localparam int unsigned RESET_ACCEPT_CYCLES = 3;

  logic                  clk;
  logic                  rst_n;

  // ===========================================================================
  // DUT and models
  // ===========================================================================
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [    ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [    ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;

  ptd_dma_rd_if rd[RD_CLIENTS] ();
  ptd_dma_wr_if wr[WR_CLIENTS] ();

  ptd_dma #(
      .WR_STOP(WR_STOP)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd           (rd),
      .wr           (wr),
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
      .m_axi_bresp  (m_axi_bresp),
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

  ptd_dma_tb_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
    ptd_dma_tb_rd_client #(
        .CLIENT(c)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .port (rd[c].client)
    );
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr
    ptd_dma_tb_wr_client #(
        .CLIENT(c),
        .STOP  (WR_STOP[c])
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .port (wr[c].client)
    );
  end

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $fatal(1, "FAIL: watchdog");
    end
  end

  // ===========================================================================
  // Error cases reached
  // ===========================================================================
  // Read errors delivered with a later transfer of the client already
  // accepted, and write skips of buffered rows behind a failed transfer.
  int unsigned rd_queued_fails;
  int unsigned wr_row_skips;

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_cover
    always @(posedge clk) begin
      if (rst_n && u_dut.u_rd.g_client[c].u_client.send_fail
          && u_dut.u_rd.g_client[c].u_client.used > 1) begin
        rd_queued_fails++;
      end
    end
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_cover
    always @(posedge clk) begin
      if (rst_n && u_dut.u_wr.g_client[c].u_client.skip
          && u_dut.u_wr.g_client[c].u_client.skip_rows != 0) begin
        wr_row_skips++;
      end
    end
  end

  // ===========================================================================
  // Address allocation
  // ===========================================================================
  // Every job gets fresh bytes with a gap on each side, so jobs never share
  // a beat and a write can be checked against its neighbours.
  u64 rd_next[RD_CLIENTS];
  u64 wr_next[WR_CLIENTS];

  function automatic u64 fresh(bit write, int unsigned client, int unsigned len);
    u64 addr;
    addr = (write ? wr_next[client] : rd_next[client]) + u64'(pick(2 * BEAT_BYTES, 4096));
    if (write) wr_next[client] = addr + u64'(len);
    else rd_next[client] = addr + u64'(len);
    return addr;
  endfunction

  function automatic u64 fresh_at(bit write, int unsigned client, int unsigned len,
                                  int unsigned offset);
    return beat_ceil(fresh(write, client, len + 2 * BEAT_BYTES)) + u64'(offset);
  endfunction

  // Start a little below a 4 KiB boundary
  function automatic u64 fresh_page_end(bit write, int unsigned client, int unsigned len);
    u64 base;
    base = fresh(write, client, len + 8192);
    return ((base + 4095) & ~u64'(4095)) + 4096 - u64'(pick(1, 200));
  endfunction

  function automatic int unsigned random_len();
    int unsigned roll;
    roll = pick(0, 99);
    if (roll < 30) return pick(1, 64);
    if (roll < 70) return pick(65, 1024);
    if (roll < 90) return pick(1025, 4096);
    return pick(4097, 12000);
  endfunction

  function automatic int unsigned random_ready();
    int unsigned roll;
    roll = pick(0, 3);
    return (roll == 0) ? 30 : (roll == 1) ? 70 : 100;
  endfunction

  // ===========================================================================
  // Job helpers
  // ===========================================================================
  function automatic void push_job(bit write, int unsigned client, u64 addr, int unsigned len,
                                   int unsigned ready_pct);
    if (write) wr_jobs[client].push_back(make_job(addr, len, ready_pct));
    else rd_jobs[client].push_back(make_job(addr, len, ready_pct));
  endfunction

  // One or two error windows inside the span, the second with the other code
  function automatic void push_error_job(bit write, int unsigned client, int unsigned len,
                                         int unsigned ready_pct);
    u64                addr;
    u64                low;
    int unsigned       beats;
    int unsigned       first;
    logic        [1:0] code;
    addr  = fresh(write, client, len);
    low   = beat_floor(addr);
    beats = int'((beat_ceil(addr + u64'(len)) - low) / u64'(BEAT_BYTES));
    first = pick(0, beats - 1);
    code  = chance(50) ? RESP_SLVERR : RESP_DECERR;
    add_window(low + u64'(first * BEAT_BYTES), pick(1, 2), code);
    if (first + 4 < beats && chance(50)) begin
      add_window(low + u64'(pick(first + 3, beats - 1) * BEAT_BYTES), 1,
                 (code == RESP_SLVERR) ? RESP_DECERR : RESP_SLVERR);
    end
    push_job(write, client, addr, len, ready_pct);
  endfunction

  function automatic void push_random(int unsigned jobs, int unsigned error_pct);
    for (int n = 0; n < jobs; n++) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        int unsigned len;
        len = random_len();
        if (chance(error_pct)) push_error_job(1'b0, c, len, random_ready());
        else push_job(1'b0, c, fresh(1'b0, c, len), len, random_ready());
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        int unsigned len;
        len = random_len();
        if (chance(error_pct)) push_error_job(1'b1, c, len, random_ready());
        else push_job(1'b1, c, fresh(1'b1, c, len), len, random_ready());
      end
    end
  endfunction

  task automatic wait_idle(string phase);
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_CYCLES) begin
        $display("FAIL: watchdog in phase %s after %0d cycles", phase, waited);
        for (int c = 0; c < RD_CLIENTS; c++) begin
          $display("  read client %0d: active %0d, %0d jobs queued", c, rd_active[c],
                   rd_jobs[c].size());
        end
        for (int c = 0; c < WR_CLIENTS; c++) begin
          $display("  write client %0d: active %0d, %0d jobs queued", c, wr_active[c],
                   wr_jobs[c].size());
        end
        $fatal(1, "FAIL: watchdog");
      end
    end while (!all_idle());
    repeat (20) @(posedge clk);
    if (tracked_writes != 0) begin
      fail($sformatf(
           "%s: %0d write transfers with bursts still unanswered when idle", phase, tracked_writes
           ));
    end
    foreach (closed_reads[c]) closed_reads[c].delete();
    foreach (closed_writes[c]) closed_writes[c].delete();
    $display("phase %-10s done at cycle %0d, %0d failures so far", phase, cycle, fails);
  endtask

  function automatic void clear_peaks();
    foreach (rd_peak_inflight[c]) rd_peak_inflight[c] = 0;
    foreach (wr_peak_inflight[c]) wr_peak_inflight[c] = 0;
  endfunction

  // Every client must have held at least two transfers at once
  function automatic void check_peaks(string phase);
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_peak_inflight[c] < 2) begin
        fail($sformatf("%s: read client %0d never had two transfers in flight", phase, c));
      end
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_peak_inflight[c] < 2) begin
        fail($sformatf("%s: write client %0d never had two transfers in flight", phase, c));
      end
    end
    $display("%s: peak transfers in flight, read %p, write %p", phase, rd_peak_inflight,
             wr_peak_inflight);
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic run_directed();
    int unsigned lens[6] = '{1, 31, 32, 33, 64, 95};
    set_timing(1, 30, 80, 1'b1);
    for (int c = 0; c < RD_CLIENTS; c++) begin
      foreach (lens[i]) begin
        push_job(1'b0, c, fresh_at(1'b0, c, lens[i], 0), lens[i], 100);
        push_job(1'b0, c, fresh_at(1'b0, c, lens[i], 1), lens[i], 60);
        push_job(1'b0, c, fresh_at(1'b0, c, lens[i], BEAT_BYTES - 1), lens[i], 100);
        push_job(1'b0, c, fresh(1'b0, c, lens[i]), lens[i], 60);
      end
      push_job(1'b0, c, fresh_page_end(1'b0, c, 700), 700, 100);
      push_error_job(1'b0, c, 33, 100);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      foreach (lens[i]) begin
        push_job(1'b1, c, fresh_at(1'b1, c, lens[i], 0), lens[i], 100);
        push_job(1'b1, c, fresh_at(1'b1, c, lens[i], 1), lens[i], 60);
        push_job(1'b1, c, fresh_at(1'b1, c, lens[i], BEAT_BYTES - 1), lens[i], 100);
        push_job(1'b1, c, fresh(1'b1, c, lens[i]), lens[i], 60);
      end
      push_job(1'b1, c, fresh_page_end(1'b1, c, 700), 700, 100);
      push_error_job(1'b1, c, 33, 100);
    end
    push_job(1'b0, RD_INPUT, fresh(1'b0, RD_INPUT, MAX_BYTES), MAX_BYTES, 100);
    push_job(1'b1, WR_SOFT, fresh(1'b1, WR_SOFT, MAX_BYTES), MAX_BYTES, 100);
    wait_idle("directed");
  endtask

  task automatic run_random(string phase, int unsigned latency, int unsigned ready_pct);
    set_timing(1, latency, ready_pct, 1'b1);
    clear_peaks();
    push_random(40, 15);
    wait_idle(phase);
    check_peaks(phase);
  endtask

  // An error on one transfer with later ones of the same client queued
  // behind it. The later ones must complete with the right data.
  task automatic run_queued_errors();
    set_timing(20, 160, 80, 1'b1);
    clear_peaks();
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        int unsigned len;
        if (round % 2 == 1) push_job(1'b0, c, fresh(1'b0, c, 200), 200, 100);
        push_error_job(1'b0, c, pick(33, 3000), random_ready());
        for (int n = 0; n < 3; n++) begin
          len = pick(1, 2500);
          push_job(1'b0, c, fresh(1'b0, c, len), len, random_ready());
        end
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        int unsigned len;
        if (round % 2 == 1) push_job(1'b1, c, fresh(1'b1, c, 200), 200, 100);
        push_error_job(1'b1, c, pick(33, 3000), random_ready());
        for (int n = 0; n < 3; n++) begin
          len = pick(1, 2500);
          push_job(1'b1, c, fresh(1'b1, c, len), len, random_ready());
        end
      end
    end
    wait_idle("queued-errors");
    check_peaks("queued-errors");
    $display("queued-errors: %0d read errors with a transfer queued behind, %0d write skips",
             rd_queued_fails, wr_row_skips);
    if (rd_queued_fails == 0 || wr_row_skips == 0) begin
      fail("queued-errors: an error with a transfer queued behind it was never reached");
    end
  endtask

  // A memory that takes AW only after the first W beat of its burst. Every
  // client writes, and some W beats must lead their AW.
  task automatic run_aw_after_w();
    int unsigned early_before;
    set_timing(1, 40, 100, 1'b1);
    aw_after_w   = 1'b1;
    early_before = w_early_beats;
    clear_peaks();
    push_random(20, 10);
    wait_idle("aw-after-w");
    check_peaks("aw-after-w");
    aw_after_w = 1'b0;
    $display("aw-after-w: %0d W beats ahead of their AW", w_early_beats - early_before);
    if (w_early_beats == early_before) fail("aw-after-w: no W beat came ahead of its AW");
  endtask

  task automatic run_bulk();
    set_timing(5, 80, 85, 1'b1);
    push_job(1'b0, RD_INPUT, fresh(1'b0, RD_INPUT, BULK_BYTES), BULK_BYTES, 100);
    push_random(10, 10);
    wait_idle("bulk");
  endtask

  // Read back bytes that earlier jobs wrote
  task automatic run_readback();
    set_timing(1, 60, 80, 1'b1);
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int n = 0; n < 8 && written.size() != 0; n++) begin
        range_t      range;
        int unsigned skip;
        int unsigned len;
        range = written[pick(0, written.size()-1)];
        skip  = pick(0, range.len - 1);
        len   = pick(1, range.len - skip);
        push_job(1'b0, c, range.addr + u64'(skip), len, random_ready());
      end
    end
    wait_idle("readback");
  endtask

  // Reset with bursts in flight, then a request in the first cycle after it
  task automatic run_reset(bit on_write);
    int unsigned waited;
    u64          released;
    int unsigned rd_before[RD_CLIENTS];
    int unsigned wr_before[WR_CLIENTS];

    set_timing(20, 120, 70, 1'b1);
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int n = 0; n < 3; n++) push_job(1'b0, c, fresh(1'b0, c, 6000), 6000, 80);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int n = 0; n < 3; n++) push_job(1'b1, c, fresh(1'b1, c, 6000), 6000, 80);
    end
    repeat (pick(100, 400)) @(posedge clk);

    waited = 0;
    while (waited < 5000 && !(on_write ? (m_axi_wvalid && !m_axi_wlast)
                                       : (m_axi_rvalid && !m_axi_rlast))) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) begin
      fail($sformatf("reset round %0d found no burst in flight", on_write));
    end

    begin
      int unsigned queued;
      queued = 0;
      foreach (rd_inflight[c]) if (rd_inflight[c] >= 2) queued++;
      foreach (wr_inflight[c]) if (wr_inflight[c] >= 2) queued++;
      $display("reset round %0d: %0d clients hold two or more transfers", on_write, queued);
      if (queued < 3) begin
        fail($sformatf(
             "reset round %0d found only %0d clients with queued transfers", on_write, queued));
      end
    end

    // Queue the first requests once reset is low, so the clients hold them
    foreach (rd_jobs[c]) rd_jobs[c].delete();
    foreach (wr_jobs[c]) wr_jobs[c].delete();
    windows.delete();
    $display("reset round %0d at cycle %0d with a%s burst in flight", on_write, cycle,
             on_write ? " W" : "n R");
    rst_n <= 1'b0;
    @(posedge clk);
    hold_in_reset = 1'b1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      int unsigned len;
      len = pick(1, 300);
      push_job(1'b0, c, fresh(1'b0, c, len), len, 100);
      rd_before[c] = rd_done[c];
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      int unsigned len;
      len = pick(1, 300);
      push_job(1'b1, c, fresh(1'b1, c, len), len, 100);
      wr_before[c] = wr_done[c];
    end
    repeat (pick(2, 6)) @(posedge clk);
    rst_n <= 1'b1;
    released = cycle;
    @(posedge clk);
    hold_in_reset = 1'b0;
    wait_idle(on_write ? "reset-w" : "reset-r");

    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_done[c] != rd_before[c] + 1) begin
        fail($sformatf("read client %0d: request after reset did not complete", c));
      end else if (rd_accept_cycle[c] - released > u64'(RESET_ACCEPT_CYCLES)) begin
        fail($sformatf(
             "read client %0d: accepted %0d cycles after reset", c, rd_accept_cycle[c] - released));
      end
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_done[c] != wr_before[c] + 1) begin
        fail($sformatf("write client %0d: request after reset did not complete", c));
      end else if (wr_accept_cycle[c] - released > u64'(RESET_ACCEPT_CYCLES)) begin
        fail($sformatf(
             "write client %0d: accepted %0d cycles after reset", c, wr_accept_cycle[c] - released
             ));
      end
    end

    // Traffic after reset must be back to normal
    set_timing(1, 40, 90, 1'b1);
    push_random(3, 10);
    wait_idle("post-reset");
  endtask

  // ===========================================================================
  // Rates behind a fixed 200-cycle memory
  // ===========================================================================
  // Read rate floors in beats per cycle, about 0.9 of what each buffer
  // allows: B beats of buffer keep B beats in flight over a round trip of
  // about 240 cycles.
  function automatic real rd_floor(int unsigned client);
    case (client)
      RD_INPUT, RD_HARQ: return MIN_RATE;
      RD_DESC:           return 0.45;
      default:           return 0.22;
    endcase
  endfunction

  // The completion client has one burst of buffer, so it fills while the
  // W channel drains and loses a few cycles per burst.
  function automatic real wr_floor(int unsigned client);
    return (client == WR_CPL) ? 0.85 : WR_MIN_RATE;
  endfunction

  function automatic void clear_counts();
    foreach (rd_beats[c]) rd_beats[c] = 0;
    foreach (wr_beats[c]) wr_beats[c] = 0;
  endfunction

  function automatic real rd_rate(int unsigned client);
    return real'(rd_beats[client]) / real'(rd_last_cycle[client] - rd_first_cycle[client] + 1);
  endfunction

  // Transfers of one client back to back, each len bytes
  task automatic rd_stream(int unsigned client, int unsigned len, int unsigned count);
    for (int n = 0; n < count; n++)
      push_job(1'b0, client, fresh_at(1'b0, client, len, 0), len, 100);
  endtask

  task automatic wr_stream(int unsigned client, int unsigned len, int unsigned count);
    for (int n = 0; n < count; n++)
      push_job(1'b1, client, fresh_at(1'b1, client, len, 0), len, 100);
  endtask

  task automatic run_rates();
    real rate;
    set_timing(FIXED_LATENCY, FIXED_LATENCY, 100, 1'b0);

    // Each read client alone
    for (int c = 0; c < RD_CLIENTS; c++) begin
      clear_counts();
      clear_peaks();
      rd_stream(c, RATE_BYTES, 2);
      wait_idle($sformatf("rate-rd%0d", c));
      rate = rd_rate(c);
      $display("RATE read client %0d alone: %0d beats in %0d cycles = %0.3f beats per cycle", c,
               rd_beats[c], rd_last_cycle[c] - rd_first_cycle[c] + 1, rate);
      if (rate < rd_floor(c)) begin
        fail($sformatf("read client %0d rate %0.3f is below %0.2f", c, rate, rd_floor(c)));
      end
    end

    // Input LLRs and HARQ read together share the R channel
    begin
      u64 first;
      u64 last;
      clear_counts();
      rd_stream(RD_INPUT, RATE_BYTES, 2);
      rd_stream(RD_HARQ, RATE_BYTES, 2);
      wait_idle("rate-combine");
      first = (rd_first_cycle[RD_INPUT] < rd_first_cycle[RD_HARQ]) ? rd_first_cycle[RD_INPUT]
                                                                   : rd_first_cycle[RD_HARQ];
      last = (rd_last_cycle[RD_INPUT] > rd_last_cycle[RD_HARQ]) ? rd_last_cycle[RD_INPUT]
                                                                : rd_last_cycle[RD_HARQ];
      rate = real'(rd_beats[RD_INPUT] + rd_beats[RD_HARQ]) / real'(last - first + 1);
      $display("RATE input and HARQ together: %0d beats in %0d cycles = %0.3f beats per cycle",
               rd_beats[RD_INPUT] + rd_beats[RD_HARQ], last - first + 1, rate);
      if (rate < MIN_RATE) begin
        fail($sformatf("input and HARQ together %0.3f is below %0.2f", rate, MIN_RATE));
      end
    end

    // Short transfers: eight descriptors and a K = 504 encoder input
    begin
      u64 start;
      clear_counts();
      clear_peaks();
      start = cycle;
      rd_stream(RD_DESC, 1024, 16);
      wait_idle("rate-desc");
      $display("RATE read client %0d, 16 transfers of 1 KiB: %0d cycles, %0d in flight at most",
               RD_DESC, rd_last_cycle[RD_DESC] - start, rd_peak_inflight[RD_DESC]);
      clear_peaks();
      start = cycle;
      rd_stream(RD_ENC_IN, 63, 64);
      wait_idle("rate-encin");
      rate = 64.0 / real'(rd_last_cycle[RD_ENC_IN] - start);
      $display("RATE read client %0d, 64 transfers of 63 bytes: %0.1f cycles each, %0d in flight",
               RD_ENC_IN, 1.0 / rate, rd_peak_inflight[RD_ENC_IN]);
      if (rd_peak_inflight[RD_ENC_IN] < 7) begin
        fail($sformatf("encoder input held only %0d transfers", rd_peak_inflight[RD_ENC_IN]));
      end
    end

    // Each write client alone, rate of data taken
    for (int c = 0; c < WR_CLIENTS; c++) begin
      clear_counts();
      wr_stream(c, RATE_BYTES, 2);
      wait_idle($sformatf("rate-wr%0d", c));
      rate = real'(wr_beats[c]) / real'(wr_last_cycle[c] - wr_first_cycle[c] + 1);
      $display("RATE write client %0d alone: %0d beats in %0d cycles = %0.3f beats per cycle", c,
               wr_beats[c], wr_last_cycle[c] - wr_first_cycle[c] + 1, rate);
      if (rate < wr_floor(c)) begin
        fail($sformatf("write client %0d rate %0.3f is below %0.2f", c, rate, wr_floor(c)));
      end
    end

    // Short writes: one completion record and a K = 504 encoder output
    begin
      u64 start;
      clear_peaks();
      start = cycle;
      wr_stream(WR_ENC_OUT, 67, 64);
      wait_idle("rate-encout");
      rate = 64.0 / real'(cycle - 20 - start);
      $display("RATE write client %0d, 64 transfers of 67 bytes: %0.1f cycles each, %0d in flight",
               WR_ENC_OUT, 1.0 / rate, wr_peak_inflight[WR_ENC_OUT]);
      if (wr_peak_inflight[WR_ENC_OUT] < 7) begin
        fail($sformatf("encoder output held only %0d transfers", wr_peak_inflight[WR_ENC_OUT]));
      end
    end
  endtask

  // ===========================================================================
  // Stop after a failed completion write
  // ===========================================================================
  // From the cycle after a failed response of the completion client until it
  // is idle again, no burst of it may rise on AW. One that rose earlier stays
  // until its handshake. Requests are logged around each failed response.
  localparam int STOP_NEAR = 1;

  bit          stopped;
  u64          stop_cycle;
  bit          aw_held;
  u64          cpl_accepts     [                   $];
  int unsigned stop_offset_seen[-STOP_NEAR:STOP_NEAR];
  int unsigned stop_fails;
  int unsigned stop_drops;
  int unsigned stop_kept;

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped = 1'b0;
      aw_held = 1'b0;
    end else begin
      if (WR_STOP[WR_CPL] && m_axi_awvalid && m_axi_awid == AXI_ID_W'(WR_CPL) && !aw_held
          && stopped) begin
        fail($sformatf(
             "completion burst at %h rose on AW %0d cycles after a failed response",
             m_axi_awaddr,
             cycle - stop_cycle
             ));
      end
      if (m_axi_awvalid && m_axi_awid == AXI_ID_W'(WR_CPL) && aw_held && stopped
          && cycle == stop_cycle + 1) begin
        stop_kept++;
      end
      if (u_dut.u_wr.drop) stop_drops++;
      aw_held = m_axi_awvalid && !m_axi_awready;

      if (wr[WR_CPL].req_valid && wr[WR_CPL].req_ready) cpl_accepts.push_back(cycle);
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_W'(WR_CPL) && m_axi_bresp[1]) begin
        if (!stopped) begin
          stop_cycle = cycle;
          stop_fails++;
        end
        stopped = 1'b1;
      end else if (stopped && !wr_active[WR_CPL]) begin
        stopped = 1'b0;
      end
      if (stopped) begin
        foreach (cpl_accepts[i]) begin
          longint offset;
          offset = longint'(cpl_accepts[i]) - longint'(stop_cycle);
          if (offset >= -longint'(STOP_NEAR) && offset <= longint'(STOP_NEAR)) begin
            stop_offset_seen[int'(offset)]++;
          end
        end
        cpl_accepts.delete();
      end
      while (cpl_accepts.size() > 2 * STOP_NEAR + 1) void'(cpl_accepts.pop_front());
    end
  end

  // One failed record write followed by records handed over at a swept
  // distance, then the rewrite of every record from the failed one on. The
  // last sweep runs on a memory that takes AW only after W.
  localparam int unsigned STOP_TRIALS = 144;

  task automatic run_stop();
    int unsigned early_before;
    early_before = w_early_beats;
    for (int trial = 0; trial < STOP_TRIALS; trial++) begin
      u64          base;
      int unsigned count;
      u64          addrs [$];
      int unsigned lens  [$];
      xfer_t       job;
      if (trial < 48) set_timing(8, 8, 100, 1'b0);
      else if (trial < 96) set_timing(2, 30, 60, 1'b1);
      else set_timing(2, 30, 100, 1'b1);
      aw_after_w = (trial >= 96);
      count = pick(3, 6);
      base = (fresh(1'b1, WR_CPL, 8192) + 4095) & ~u64'(4095);
      addrs.delete();
      lens.delete();
      for (int n = 0; n < count; n++) begin
        addrs.push_back(base + u64'(n * 512));
        lens.push_back(BEAT_BYTES * pick(1, 8));
      end
      add_window(addrs[0], 1, chance(50) ? RESP_SLVERR : RESP_DECERR);
      for (int n = 0; n < count; n++) begin
        job = make_job(addrs[n], lens[n], 100);
        if (n == 1) job.gap = trial % 48;
        wr_jobs[WR_CPL].push_back(job);
      end
      wait_idle($sformatf("stop %0d", trial));
      if (stopped) fail("completion client still stopped when idle");

      // Rewrite from the failed record on
      for (int n = 0; n < count; n++) push_job(1'b1, WR_CPL, addrs[n], lens[n], 100);
      wait_idle($sformatf("rewrite %0d", trial));
    end
    aw_after_w = 1'b0;
    $display("stop: %0d failed responses, %0d unwritten, %0d dropped from AW, %0d kept on AW",
             stop_fails, unwritten.size(), stop_drops, stop_kept);
    for (int offset = -STOP_NEAR; offset <= STOP_NEAR; offset++) begin
      $display("stop: %0d hand-overs %0d cycles from a failed response", stop_offset_seen[offset],
               offset);
      if (stop_offset_seen[offset] == 0) begin
        fail($sformatf("stop: no hand-over %0d cycles from a failed response", offset));
      end
    end
    if (stop_fails != STOP_TRIALS || unwritten.size() == 0 || stop_drops == 0) begin
      fail("stop: a failed response, an unwritten transfer or a drop was never reached");
    end
    $display("stop: %0d W beats ahead of their AW", w_early_beats - early_before);
    if (w_early_beats == early_before) fail("stop: no W beat came ahead of its AW");
  endtask

  // ===========================================================================
  // Writes held behind a failed transfer
  // ===========================================================================
  // A write of two to six bursts fails on its first or second burst, and
  // AWREADY stays low after the failing burst, so the error returns while
  // later bursts still wait for AW. One to three writes of the same client are queued behind it. The
  // memory model checks the order and shape of the bursts, and the client
  // checks which bytes were written.
  localparam int unsigned HELD_TRIALS = 60;

  function automatic string counts(int unsigned values[WR_CLIENTS]);
    string text;
    text = "";
    foreach (values[c]) text = {text, (c == 0) ? "" : " ", $sformatf("%0d", values[c])};
    return text;
  endfunction

  task automatic run_held_writes();
    int unsigned early_before[WR_CLIENTS];
    int unsigned held_before [WR_CLIENTS];
    int unsigned late_before [WR_CLIENTS];
    int unsigned early_seen  [WR_CLIENTS];
    int unsigned held_seen   [WR_CLIENTS];
    int unsigned late_seen   [WR_CLIENTS];

    early_before = early_fails;
    held_before  = held_starts;
    late_before  = late_bursts;
    for (int trial = 0; trial < HELD_TRIALS; trial++) begin
      int unsigned       client;
      int unsigned       beats;
      int unsigned       len;
      int unsigned       fail_beat;
      u64                addr;
      logic        [1:0] code;

      client = trial % WR_CLIENTS;
      set_timing(2, 20, (trial % 3 == 2) ? 80 : 100, 1'b1);
      aw_error_stall = (trial % 4 == 3) ? pick(1, 60) : pick(60, 300);

      // Failed transfer
      beats = pick(33, 160);
      len = beats * BEAT_BYTES - pick(0, BEAT_BYTES - 1);
      addr = (trial % 5 == 4) ? fresh_page_end(1'b1, client, len) : fresh(1'b1, client, len);
      beats = int'((beat_ceil(addr + u64'(len)) - beat_floor(addr)) / u64'(BEAT_BYTES));
      fail_beat = (beats > 40 && chance(25)) ? pick(32, 40) : pick(0, 3);
      code = chance(50) ? RESP_SLVERR : RESP_DECERR;
      add_window(beat_floor(addr) + u64'(fail_beat * BEAT_BYTES), 1, code);
      push_job(1'b1, client, addr, len, 100);

      // Later writes of the same client, and light traffic on the others.
      // A stopping client gets record-sized writes of one burst, because the
      // interface gives no response for a later write of it that is cut off
      // after its first burst.
      for (int n = pick(1, 3); n > 0; n--) begin
        if (WR_STOP[client]) begin
          len = BEAT_BYTES * pick(1, 8);
          push_job(1'b1, client, (fresh(1'b1, client, len + 256) + 255) & ~u64'(255), len, 100);
        end else begin
          len = pick(1, 2000);
          push_job(1'b1, client, fresh(1'b1, client, len), len, chance(50) ? 100 : 70);
        end
      end
      if (trial % 2 == 1) begin
        for (int c = 0; c < WR_CLIENTS; c++) begin
          if (c == client) continue;
          len = pick(1, 600);
          push_job(1'b1, c, fresh(1'b1, c, len), len, 100);
        end
      end
      wait_idle($sformatf("held %0d", trial));
    end
    aw_error_stall = 0;

    for (int c = 0; c < WR_CLIENTS; c++) begin
      early_seen[c] = early_fails[c] - early_before[c];
      held_seen[c]  = held_starts[c] - held_before[c];
      late_seen[c]  = late_bursts[c] - late_before[c];
      if (early_seen[c] == 0) begin
        fail($sformatf("held: write client %0d never failed before its last burst", c));
      end
      if (!WR_STOP[c] && held_seen[c] == 0) begin
        fail($sformatf("held: write client %0d never started a transfer behind a failed one", c));
      end
    end
    $display("held: per write client, failed before their last burst %s, bursts after the error %s",
             counts(early_seen), counts(late_seen));
    $display("held: per write client, next transfers started %s", counts(held_seen));
    if (late_seen.sum() == 0)
      fail("held: no burst of a failed transfer was requested after its error");
  endtask

  // ===========================================================================
  // Test program
  // ===========================================================================
  initial begin
    string seed_name;
    if (!$value$plusargs("seed=%s", seed_name)) begin
      seed_name = "unnamed";
    end
    $display("ptd_dma unit test, seed %s", seed_name);

    cycle = 0;
    fails = 0;
    w_early_beats = 0;
    rd_queued_fails = 0;
    wr_row_skips = 0;
    hold_in_reset = 1'b0;
    for (int c = 0; c < RD_CLIENTS; c++) rd_next[c] = (u64'(c) + 1) << 40 | u64'($urandom());
    for (int c = 0; c < WR_CLIENTS; c++) wr_next[c] = (u64'(c) + 8) << 40 | u64'($urandom());
    wr_next[WR_CLIENTS-1] = u64'(48'hFFF0_0000_0000) | u64'($urandom());

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (WR_STOP != '0) begin
      run_stop();
      run_held_writes();
    end else begin
      run_directed();
      run_random("random", 40, 100);
      run_random("slow", 150, 50);
      run_bulk();
      run_readback();
      run_queued_errors();
      run_reset(1'b0);
      run_reset(1'b1);
      run_rates();
      run_aw_after_w();
      run_held_writes();
    end

    $display(
        "read jobs %0d (%0d ended in error, %0d bytes), write jobs %0d (%0d ended in error, %0d bytes)",
        rd_done.sum(), rd_failed, rd_bytes, wr_done.sum(), wr_failed, wr_bytes);
    if (fails == 0) begin
      $display("PASS: ptd_dma seed %s, %0d cycles", seed_name, cycle);
      $finish;
    end else begin
      $display("FAIL: ptd_dma seed %s, %0d failures", seed_name, fails);
      $fatal(1, "FAIL");
    end
  end

endmodule
