// =============================================================================
// ptd_dma_tb_pkg.sv : DMA testbench memory image, jobs and knobs
// =============================================================================

package ptd_dma_tb_pkg;
  import ptd_pkg::*;

  typedef longint unsigned u64;

  localparam int unsigned FAIL_LIMIT = 20;
  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;
  localparam u64 BEAT_MASK = u64'(BEAT_BYTES) - 1;

  // ===========================================================================
  // Run state
  // ===========================================================================
  u64 cycle;
  int unsigned fails;

  function automatic void fail(string msg);
    $display("FAIL: [cycle %0d] %s", cycle, msg);
    fails++;
    if (fails >= FAIL_LIMIT) begin
      $fatal(1, "FAIL: stopping after %0d errors", fails);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================
  byte unsigned mem[u64];

  // Bytes never written read as a hash of their address
  function automatic byte unsigned background(u64 addr);
    u64 mixed;
    mixed = addr * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[30:23];
  endfunction

  function automatic byte unsigned peek(u64 addr);
    return mem.exists(addr) ? mem[addr] : background(addr);
  endfunction

  function automatic u64 beat_floor(u64 addr);
    return addr & ~BEAT_MASK;
  endfunction

  function automatic u64 beat_ceil(u64 addr);
    return (addr + BEAT_MASK) & ~BEAT_MASK;
  endfunction

  // ===========================================================================
  // Error windows
  // ===========================================================================
  typedef struct {
    u64         low;
    u64         high;
    logic [1:0] resp;
  } window_t;

  window_t windows[$];

  function automatic void add_window(u64 addr, int unsigned beats, logic [1:0] resp);
    window_t window;
    window.low  = beat_floor(addr);
    window.high = window.low + u64'(beats * BEAT_BYTES);
    window.resp = resp;
    windows.push_back(window);
  endfunction

  // Code of the lowest window that overlaps [low, high)
  function automatic logic [1:0] window_resp(u64 low, u64 high);
    logic [1:0] resp;
    u64         first;
    resp  = RESP_OKAY;
    first = '1;
    foreach (windows[i]) begin
      if (windows[i].low < high && low < windows[i].high && windows[i].low < first) begin
        first = windows[i].low;
        resp  = windows[i].resp;
      end
    end
    return resp;
  endfunction

  // First address in [low, high) that lies in a window, or high
  function automatic u64 window_start(u64 low, u64 high);
    u64 first;
    first = high;
    foreach (windows[i]) begin
      if (windows[i].low < high && low < windows[i].high) begin
        if (windows[i].low <= low) begin
          first = low;
        end else if (windows[i].low < first) begin
          first = windows[i].low;
        end
      end
    end
    return first;
  endfunction

  function automatic void drop_windows(u64 low, u64 high);
    for (int i = windows.size() - 1; i >= 0; i--) begin
      if (windows[i].low < high && low < windows[i].high) begin
        windows.delete(i);
      end
    end
  endfunction

  // ===========================================================================
  // Memory timing
  // ===========================================================================
  int unsigned latency_min = 1;
  int unsigned latency_max = 40;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  bit reorder = 1'b1;

  // AWREADY waits for the first WVALID of its burst, and WREADY stays high
  bit aw_after_w = 1'b0;
  int unsigned w_early_beats;

  function automatic void set_timing(int unsigned low, int unsigned high, int unsigned ready_pct,
                                     bit shuffle);
    latency_min  = low;
    latency_max  = high;
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct  = ready_pct;
    r_valid_pct  = ready_pct;
    b_valid_pct  = ready_pct;
    reorder      = shuffle;
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================
  typedef struct {
    u64          addr;
    int unsigned len;
    int unsigned ready_pct;
    logic [1:0]  expect_resp;
    u64          ok_bytes;
    int unsigned gap;
  } xfer_t;

  typedef struct {
    u64          addr;
    int unsigned len;
  } range_t;

  xfer_t rd_jobs[RD_CLIENTS][$];
  xfer_t wr_jobs[WR_CLIENTS][$];
  bit rd_active[RD_CLIENTS];
  bit wr_active[WR_CLIENTS];
  range_t written[$];

  // Completed jobs and the errors they reported
  int unsigned rd_done[RD_CLIENTS];
  int unsigned wr_done[WR_CLIENTS];
  int unsigned rd_failed;
  int unsigned wr_failed;
  int unsigned rd_bytes;
  int unsigned wr_bytes;

  // Byte ranges that each write client may change
  range_t open_writes[WR_CLIENTS][$];

  // Ranges of failed transfers, which must see no further burst
  range_t closed_reads[RD_CLIENTS][$];
  range_t closed_writes[WR_CLIENTS][$];

  function automatic bit in_ranges(const ref range_t ranges[$], u64 addr);
    foreach (ranges[i]) begin
      if (addr >= ranges[i].addr && addr < ranges[i].addr + u64'(ranges[i].len)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drop_range(ref range_t ranges[$], u64 addr);
    foreach (ranges[i]) begin
      if (ranges[i].addr == addr) begin
        ranges.delete(i);
        return;
      end
    end
  endfunction

  // Requests a client may hold at once, 0 for as many as the DMA takes, and
  // the chance of presenting a waiting request in a cycle
  int unsigned max_inflight = 0;
  int unsigned request_pct = 100;

  // Timing of each client since its counters were last cleared
  u64 rd_first_cycle[RD_CLIENTS];
  u64 rd_last_cycle[RD_CLIENTS];
  int unsigned rd_beats[RD_CLIENTS];
  u64 rd_accept_cycle[RD_CLIENTS];
  u64 wr_accept_cycle[WR_CLIENTS];
  u64 wr_first_cycle[WR_CLIENTS];
  u64 wr_last_cycle[WR_CLIENTS];
  int unsigned wr_beats[WR_CLIENTS];
  int unsigned rd_inflight[RD_CLIENTS];
  int unsigned wr_inflight[WR_CLIENTS];
  int unsigned rd_peak_inflight[RD_CLIENTS];
  int unsigned wr_peak_inflight[WR_CLIENTS];

  // Clients present a queued request while rst_n is low
  bit hold_in_reset;

  // Transfers of stopping clients that came back unwritten
  range_t unwritten[$];

  // Expected outcome from the windows in place when the job is made
  function automatic xfer_t make_job(u64 addr, int unsigned len, int unsigned ready_pct);
    xfer_t job;
    u64 low;
    u64 high;
    low             = beat_floor(addr);
    high            = beat_ceil(addr + u64'(len));
    job.addr        = addr;
    job.len         = len;
    job.ready_pct   = ready_pct;
    job.expect_resp = window_resp(low, high);
    job.ok_bytes    = (window_start(low, high) > addr) ? window_start(low, high) - addr : 0;
    job.gap         = 0;
    return job;
  endfunction

  // ===========================================================================
  // Writes behind a failed transfer
  // ===========================================================================
  // AWREADY stays low for this many cycles after an erroring AW burst is taken
  int unsigned aw_error_stall = 0;

  // Beat spans of write bursts taken with OKAY, whose bytes must be written
  range_t issued_ok[WR_CLIENTS][$];

  // Write transfers followed on AW, failures with bursts not yet requested,
  // bursts of those requested after the error, and transfers of the same ID
  // that started next
  int unsigned tracked_writes;
  int unsigned early_fails[WR_CLIENTS];
  int unsigned late_bursts[WR_CLIENTS];
  int unsigned held_starts[WR_CLIENTS];

  // Beats of the burst that starts at beat_addr, split at 32 beats and 4 KiB
  function automatic int unsigned burst_beats(u64 beat_addr, u64 end_addr);
    u64 to_end;
    u64 to_page;
    if (beat_addr >= end_addr) return 0;
    to_end  = (beat_ceil(end_addr) - beat_addr) / u64'(BEAT_BYTES);
    to_page = (u64'(4096) - (beat_addr & u64'(4095))) / u64'(BEAT_BYTES);
    if (to_end < to_page) return (to_end < 32) ? int'(to_end) : 32;
    return (to_page < 32) ? int'(to_page) : 32;
  endfunction

  function automatic void drop_overlaps(ref range_t ranges[$], input u64 low, input u64 high);
    for (int i = ranges.size() - 1; i >= 0; i--) begin
      if (ranges[i].addr < high && low < ranges[i].addr + u64'(ranges[i].len)) ranges.delete(i);
    end
  endfunction

  function automatic bit all_idle();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_active[c] || rd_jobs[c].size() != 0) return 1'b0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_active[c] || wr_jobs[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

endpackage
