// =============================================================================
// ptd_axi_mem_bfm.sv : AXI4 subordinate memory with errors and reordering
// =============================================================================

module ptd_axi_mem_bfm
  import ptd_tb_pkg::*;
#(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned DATA_W = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic                awvalid,
    output logic                awready,
    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic [         3:0] awcache,
    input  logic [         2:0] awprot,
    input  logic                wvalid,
    output logic                wready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    output logic                bvalid,
    input  logic                bready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    input  logic                arvalid,
    output logic                arready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic [         3:0] arcache,
    input  logic [         2:0] arprot,
    output logic                rvalid,
    input  logic                rready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LINE_SHIFT = $clog2(STRB_W);
  localparam int unsigned MAX_BEATS = 32;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned PAGE_BYTES = 4096;

  typedef logic [DATA_W-1:0] line_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    logic [8:0]      beats;
    logic [63:0]     due;
    logic [31:0]     order;
    logic [1:0]      forced;
    logic [63:0]     asked;
  } burst_t;

  typedef struct packed {
    line_t             data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    logic [7:0]      len;
    logic [63:0]     when;
  } ar_log_t;

  // Write beat kept back until the response of its burst
  typedef struct packed {
    logic [31:0]       order;
    logic [63:0]       addr;
    line_t             data;
    logic [STRB_W-1:0] strb;
  } held_t;

  // Cycle of the address, cycle of the response and size of each write
  // burst, in order per ID
  typedef struct packed {
    logic [63:0] asked;
    logic [63:0] when;
    logic [8:0]  beats;
  } b_log_t;

  // ===========================================================================
  // Storage and settings
  // ===========================================================================
  sparse_memory                                mem = new();

  int unsigned                                 rd_latency_min;
  int unsigned                                 rd_latency_max;
  int unsigned                                 wr_latency_min;
  int unsigned                                 wr_latency_max;
  int unsigned                                 ready_pct;
  int unsigned                                 w_ready_pct;
  int unsigned                                 gap_pct;
  bit                                          reorder;
  bit                                          interleave;
  bit                                          interleave_asked;
  int unsigned                                 stall_permille;
  int unsigned                                 stall_max;
  bit                                          aw_wait_w;
  bit                                          w_wait_aw;
  int unsigned                                 aw_wait_max;
  bit                                          commit_at_b;

  // Address ready held low for a number of cycles after the handshake of
  // the n-th burst of one ID, counted over the run
  int                                          ar_pause_id;
  int unsigned                                 ar_pause_after;
  int unsigned                                 ar_pause_cycles;
  int                                          aw_pause_id;
  int unsigned                                 aw_pause_after;
  int unsigned                                 aw_pause_cycles;

  int unsigned                                 err_rd_nth;
  int unsigned                                 err_wr_nth;
  int                                          err_rd_id;
  int                                          err_wr_id;
  logic            [                      1:0] err_count_resp;

  // ===========================================================================
  // Statistics, visible to the tests
  // ===========================================================================
  int unsigned                                 rd_bursts        [IDS];
  int unsigned                                 rd_beats         [IDS];
  int unsigned                                 wr_bursts        [IDS];
  int unsigned                                 wr_beats         [IDS];
  int unsigned                                 b_count          [IDS];
  longint unsigned                             last_b_cycle     [IDS];
  logic            [                      1:0] last_b_resp      [IDS];
  int unsigned                                 rd_outstanding;
  int unsigned                                 wr_outstanding;
  int unsigned                                 rd_peak;
  int unsigned                                 wr_peak;
  int unsigned                                 rd_beat_total;
  int unsigned                                 w_beat_total;
  int unsigned                                 w_burst_beat;
  bit                                          log_ar;
  ar_log_t                                     ar_log           [  $];
  b_log_t                                      b_log            [IDS] [$];

  // ===========================================================================
  // Channel state
  // ===========================================================================
  burst_t                                      rd_queue         [IDS] [$];
  burst_t                                      b_queue          [IDS] [$];
  burst_t                                      aw_queue         [  $];
  wbeat_t                                      w_queue          [  $];
  int unsigned                                 aw_beats_taken;
  int unsigned                                 aw_accepted;
  int unsigned                                 w_started;
  int unsigned                                 aw_waited;
  bit                                          aw_any_error;
  logic            [                      1:0] aw_error_resp;
  held_t                                       held             [  $];
  int unsigned                                 w_waited;
  int unsigned                                 w_waits;
  int unsigned                                 held_bursts;
  int unsigned                                 held_dropped;

  bit                                          r_active;
  int unsigned                                 r_id;
  int unsigned                                 rd_sent          [IDS];
  int unsigned                                 rd_seen          [IDS];
  int unsigned                                 wr_seen          [IDS];
  int unsigned                                 wr_forced        [IDS];
  int unsigned                                 rd_forced        [IDS];
  int unsigned                                 interleaved;
  int unsigned                                 order_counter;
  int unsigned                                 rd_overtakes;
  int unsigned                                 wr_overtakes;
  int unsigned                                 stalls;

  // Remaining cycles of a long stall, per channel
  int unsigned                                 ar_stall;
  int unsigned                                 aw_stall;
  int unsigned                                 w_stall;
  int unsigned                                 r_stall;
  int unsigned                                 b_stall;

  // Previous-cycle copies for the stability checks
  logic                                        aw_hold;
  logic                                        w_hold;
  logic                                        ar_hold;
  logic            [ID_W+ADDR_W+8+3+2+4+3-1:0] aw_prev;
  logic            [          DATA_W+STRB_W:0] w_prev;
  logic            [ID_W+ADDR_W+8+3+2+4+3-1:0] ar_prev;

  // ===========================================================================
  // Burst helpers
  // ===========================================================================
  function automatic longint unsigned beat_address(input burst_t burst, input int unsigned beat);
    if (beat == 0) return burst.addr;
    return (burst.addr & ~longint'(STRB_W - 1)) + longint'(beat) * STRB_W;
  endfunction

  // ===========================================================================
  // Manager protocol checks
  // ===========================================================================
  function automatic void check_request(input string channel, input logic [ID_W-1:0] id,
                                        input longint unsigned addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst,
                                        input logic [3:0] cache, input logic [2:0] prot);
    longint unsigned first = addr & ~longint'(STRB_W - 1);
    if (burst != 2'b01) fail($sformatf("%s id %0d: burst type %0d, not INCR", channel, id, burst));
    if (size != 3'(LINE_SHIFT)) fail($sformatf("%s id %0d: size %0d", channel, id, size));
    if (int'(len) >= MAX_BEATS) fail($sformatf("%s id %0d: len %0d", channel, id, len));
    if ((first % PAGE_BYTES) + (longint'(len) + 1) * STRB_W > PAGE_BYTES) begin
      fail($sformatf("%s id %0d: burst at %012h len %0d crosses 4 KiB", channel, id, addr, len));
    end
    if (cache != 4'b0011) fail($sformatf("%s id %0d: cache %04b", channel, id, cache));
    if (prot != 3'b000) fail($sformatf("%s id %0d: prot %03b", channel, id, prot));
  endfunction

  // Counts bursts of the chosen ID (or of all IDs) and fails the n-th one
  function automatic logic [1:0] count_error(input bit write, input logic [ID_W-1:0] id);
    int          chosen = write ? err_wr_id : err_rd_id;
    int unsigned nth = write ? err_wr_nth : err_rd_nth;
    int unsigned slot = chosen < 0 ? 0 : int'(id);
    if (nth == 0 || (chosen >= 0 && chosen != int'(id))) return RESP_OKAY;
    if (write) begin
      wr_seen[slot]++;
      if (wr_seen[slot] != nth) return RESP_OKAY;
      wr_forced[id]++;
    end else begin
      rd_seen[slot]++;
      if (rd_seen[slot] != nth) return RESP_OKAY;
      rd_forced[id]++;
    end
    return err_count_resp;
  endfunction

  function automatic int unsigned pick_latency(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  function automatic void drop_all();
    for (int i = 0; i < IDS; i++) begin
      rd_queue[i].delete();
      b_queue[i].delete();
      rd_sent[i] = 0;
    end
    aw_queue.delete();
    w_queue.delete();
    aw_beats_taken = 0;
    aw_accepted    = 0;
    w_started      = 0;
    aw_waited      = 0;
    aw_any_error   = 1'b0;
    aw_error_resp  = RESP_OKAY;
    held.delete();
    w_waited       = 0;
    r_active       = 1'b0;
    r_id           = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
    w_burst_beat   = 0;
    aw_hold        = 1'b0;
    w_hold         = 1'b0;
    ar_hold        = 1'b0;
    ar_stall       = 0;
    aw_stall       = 0;
    w_stall        = 0;
    r_stall        = 0;
    b_stall        = 0;
  endfunction

  // Ready or response in this cycle: the per-cycle chance, and now and then a
  // long stall, so queues behind the port fill up
  function automatic bit channel_go(inout int unsigned stall, input int unsigned pct);
    if (stall != 0) begin
      stall--;
      return 1'b0;
    end
    if (stall_permille != 0 && $urandom_range(999, 0) < stall_permille) begin
      stall = $urandom_range(stall_max, 1);
      stalls++;
      return 1'b0;
    end
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic void report();
    note($sformatf(
         "AXI memory: %0d reads and %0d writes answered ahead of older bursts, %0d interleaved read bursts, %0d long stalls",
         rd_overtakes,
         wr_overtakes,
         interleaved,
         stalls
         ));
    if (w_wait_aw) note($sformatf("AXI memory: %0d W bursts waited for their address", w_waits));
    if (commit_at_b) begin
      note($sformatf(
           "AXI memory: %0d write bursts written at their response, %0d failed ones dropped",
           held_bursts,
           held_dropped
           ));
    end
  endfunction

  // Names a requested fault that never happened, so the run cannot pass
  // without exercising it
  function automatic string unused_faults();
    int unsigned reads = 0;
    int unsigned writes = 0;
    for (int i = 0; i < IDS; i++) begin
      reads += rd_forced[i];
      writes += wr_forced[i];
    end
    if (err_rd_nth != 0 && reads == 0) return "the injected read error never happened";
    if (err_wr_nth != 0 && writes == 0) return "the injected write error never happened";
    if (interleave_asked && interleaved == 0) return "read data was never interleaved";
    if (w_wait_aw && w_waits == 0) return "no W burst ever waited for its address";
    if (commit_at_b && held_bursts == 0) return "no write burst was held until its response";
    return "";
  endfunction

  function automatic bit idle();
    return rd_outstanding == 0 && wr_outstanding == 0 && w_queue.size() == 0;
  endfunction

  // ===========================================================================
  // Settings
  // ===========================================================================
  string resp_arg;
  int    interleave_value;

  initial begin
    rd_latency_min   = 20;
    rd_latency_max   = 60;
    wr_latency_min   = 20;
    wr_latency_max   = 60;
    ready_pct        = 75;
    gap_pct          = 10;
    reorder          = 1'b1;
    interleave       = 1'b1;
    interleave_asked = 1'b0;
    stall_permille   = 5;
    stall_max        = 64;
    aw_wait_w        = $test$plusargs("axi_aw_wait_w");
    w_wait_aw        = $test$plusargs("axi_w_wait_aw");
    aw_wait_max      = 20_000;
    commit_at_b      = $test$plusargs("axi_commit_at_b");
    w_waits          = 0;
    held_bursts      = 0;
    held_dropped     = 0;
    ar_pause_id      = -1;
    ar_pause_after   = 0;
    ar_pause_cycles  = 0;
    aw_pause_id      = -1;
    aw_pause_after   = 0;
    aw_pause_cycles  = 0;
    rd_overtakes     = 0;
    wr_overtakes     = 0;
    stalls           = 0;
    err_rd_nth       = 0;
    err_wr_nth       = 0;
    err_rd_id        = -1;
    err_wr_id        = -1;
    err_count_resp   = RESP_SLVERR;
    log_ar           = 1'b0;
    order_counter    = 0;
    interleaved      = 0;
    rd_peak          = 0;
    wr_peak          = 0;
    rd_beat_total    = 0;
    w_beat_total     = 0;
    for (int i = 0; i < IDS; i++) begin
      rd_bursts[i]    = 0;
      rd_beats[i]     = 0;
      wr_bursts[i]    = 0;
      wr_beats[i]     = 0;
      b_count[i]      = 0;
      last_b_cycle[i] = 0;
      last_b_resp[i]  = RESP_OKAY;
      b_log[i].delete();
      rd_seen[i]   = 0;
      wr_seen[i]   = 0;
      rd_sent[i]   = 0;
      wr_forced[i] = 0;
      rd_forced[i] = 0;
    end
    drop_all();

    if ($value$plusargs("axi_rd_lat=%d", rd_latency_min)) rd_latency_max = rd_latency_min;
    void'($value$plusargs("axi_rd_lat_max=%d", rd_latency_max));
    if ($value$plusargs("axi_wr_lat=%d", wr_latency_min)) wr_latency_max = wr_latency_min;
    void'($value$plusargs("axi_wr_lat_max=%d", wr_latency_max));
    void'($value$plusargs("axi_ready_pct=%d", ready_pct));
    w_ready_pct = ready_pct;
    void'($value$plusargs("axi_w_ready_pct=%d", w_ready_pct));
    void'($value$plusargs("axi_aw_wait_max=%d", aw_wait_max));
    void'($value$plusargs("axi_gap_pct=%d", gap_pct));
    if ($test$plusargs("axi_reorder=0")) reorder = 1'b0;
    if ($value$plusargs("axi_interleave=%d", interleave_value)) begin
      interleave       = interleave_value != 0;
      interleave_asked = interleave;
    end else if ($test$plusargs("axi_interleave")) begin
      interleave_asked = 1'b1;
    end else if (!reorder) begin
      interleave = 1'b0;
    end

    // An ideal memory (every ready high, no gaps) has no long stalls either
    if (ready_pct >= 100 && gap_pct == 0) stall_permille = 0;
    void'($value$plusargs("axi_stall_permille=%d", stall_permille));
    void'($value$plusargs("axi_stall_max=%d", stall_max));
    if (stall_max == 0) stall_permille = 0;
    void'($value$plusargs("axi_err_rd_nth=%d", err_rd_nth));
    void'($value$plusargs("axi_err_wr_nth=%d", err_wr_nth));
    void'($value$plusargs("axi_err_rd_id=%d", err_rd_id));
    void'($value$plusargs("axi_err_wr_id=%d", err_wr_id));
    if ($value$plusargs("axi_err_resp=%s", resp_arg)) begin
      err_count_resp = (resp_arg == "DECERR") ? RESP_DECERR : RESP_SLVERR;
    end
    if (ready_pct == 0) ready_pct = 1;
    if (w_ready_pct == 0) w_ready_pct = 1;
    if (gap_pct > 99) gap_pct = 99;
  end

  // ===========================================================================
  // Answer order
  // ===========================================================================
  int unsigned pick_list[$];

  // Takes the oldest burst whose answer is due, or with reordering any of
  // them; returns 0 when none is due
  function automatic bit pick_due(ref burst_t queue[IDS][$], output int unsigned id);
    int unsigned best_order;
    pick_list.delete();
    id         = 0;
    best_order = '1;
    for (int i = 0; i < IDS; i++) begin
      if (queue[i].size() != 0 && queue[i][0].due <= cycle) begin
        pick_list.push_back(i);
        if (queue[i][0].order < best_order) begin
          best_order = queue[i][0].order;
          id         = i;
        end
      end
    end
    if (pick_list.size() == 0) return 1'b0;
    if (reorder) id = pick_list[$urandom_range(pick_list.size()-1, 0)];
    return 1'b1;
  endfunction

  // ===========================================================================
  // Read side
  // ===========================================================================
  function automatic bit choose_read(output int unsigned id);
    if (!pick_due(rd_queue, id)) return 1'b0;
    if (rd_sent[id] == 0) begin
      for (int i = 0; i < IDS; i++) begin
        if (i != int'(id) && rd_queue[i].size() != 0 && rd_sent[i] == 0 &&
            rd_queue[i][0].order < rd_queue[id][0].order) begin
          rd_overtakes++;
          break;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic drive_read_beat(input int unsigned id);
    burst_t                burst = rd_queue[id][0];
    int unsigned           beat = rd_sent[id];
    longint unsigned       addr = beat_address(burst, beat);
    logic            [1:0] resp;
    line_t                 data;
    resp = burst.forced != RESP_OKAY ? burst.forced : mem.range_error(1'b0, addr);
    data = resp != RESP_OKAY ? {8{$urandom}} : mem.read_line(addr);
    rvalid <= 1'b1;
    rid    <= ID_W'(id);
    rdata  <= data;
    rresp  <= resp;
    rlast  <= (beat + 1 == burst.beats);
  endtask

  initial begin
    arready <= 1'b0;
    rvalid  <= 1'b0;
    rid     <= '0;
    rdata   <= '0;
    rresp   <= RESP_OKAY;
    rlast   <= 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        drop_all();
        arready <= 1'b0;
        rvalid  <= 1'b0;
        rlast   <= 1'b0;
        continue;
      end

      // Request stability
      if (ar_hold) begin
        if (!arvalid) fail("AR valid dropped before ready");
        if ({arid, araddr, arlen, arsize, arburst, arcache, arprot} != ar_prev) begin
          fail("AR payload changed while waiting for ready");
        end
      end
      ar_hold = arvalid && !arready;
      ar_prev = {arid, araddr, arlen, arsize, arburst, arcache, arprot};

      // Address accepted
      if (arvalid && arready) begin
        burst_t burst;
        check_request("AR", arid, longint'(araddr), arlen, arsize, arburst, arcache, arprot);
        if (rd_outstanding >= MAX_OUTSTANDING) begin
          fail($sformatf("more than %0d read bursts outstanding", MAX_OUTSTANDING));
        end
        burst.id     = arid;
        burst.addr   = 64'(araddr);
        burst.beats  = 9'(arlen) + 9'd1;
        burst.due    = cycle + 64'(pick_latency(rd_latency_min, rd_latency_max));
        burst.order  = order_counter;
        burst.forced = count_error(1'b0, arid);
        burst.asked  = cycle;
        order_counter++;
        rd_queue[arid].push_back(burst);
        rd_bursts[arid]++;
        if (int'(arid) == ar_pause_id && rd_bursts[arid] == ar_pause_after) begin
          ar_stall = ar_pause_cycles;
        end
        rd_outstanding++;
        if (rd_outstanding > rd_peak) rd_peak = rd_outstanding;
        if (log_ar) ar_log.push_back('{arid, 64'(araddr), arlen, cycle});
      end

      // Beat taken
      if (rvalid && rready) begin
        rd_beats[r_id]++;
        rd_beat_total++;
        rd_sent[r_id]++;
        if (rd_sent[r_id] == rd_queue[r_id][0].beats) begin
          void'(rd_queue[r_id].pop_front());
          rd_sent[r_id] = 0;
          rd_outstanding--;
          r_active = 1'b0;
        end else if (interleave) begin
          r_active = 1'b0;
        end
      end

      // Next beat
      if (!rvalid || rready) begin
        int unsigned id;
        if (!channel_go(r_stall, 100 - gap_pct)) begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end else if (r_active) begin
          drive_read_beat(r_id);
        end else if (choose_read(id)) begin
          if (id != r_id && rd_sent[r_id] != 0) interleaved++;
          r_id     = id;
          r_active = 1'b1;
          drive_read_beat(r_id);
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      arready <= channel_go(ar_stall, ready_pct);
    end
  end

  // ===========================================================================
  // Write side
  // ===========================================================================
  function automatic bit choose_response(output int unsigned id);
    if (!pick_due(b_queue, id)) return 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (i != int'(id) && b_queue[i].size() != 0 && b_queue[i][0].order < b_queue[id][0].order)
      begin
        wr_overtakes++;
        break;
      end
    end
    return 1'b1;
  endfunction

  // Matches buffered data beats to accepted addresses in order
  function automatic void take_write_beats();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      burst_t                burst = aw_queue[0];
      wbeat_t                beat = w_queue.pop_front();
      longint unsigned       addr = beat_address(burst, aw_beats_taken);
      longint unsigned       first = addr & ~longint'(STRB_W - 1);
      logic            [1:0] resp = mem.range_error(1'b1, addr);
      bit                    is_last = (aw_beats_taken + 1 == burst.beats);

      if (beat.last != is_last) begin
        fail($sformatf(
             "W id %0d: WLAST %0d on beat %0d of %0d",
             burst.id,
             beat.last,
             aw_beats_taken,
             burst.beats
             ));
      end
      if (aw_beats_taken == 0 && (beat.strb & ((STRB_W'(1) << (addr % STRB_W)) - 1)) != 0) begin
        fail($sformatf("W id %0d: strobes %08h below start address %012h", burst.id, beat.strb, addr
             ));
      end
      if (resp != RESP_OKAY && !aw_any_error) begin
        aw_any_error  = 1'b1;
        aw_error_resp = resp;
      end
      if (burst.forced != RESP_OKAY && !aw_any_error) begin
        aw_any_error  = 1'b1;
        aw_error_resp = burst.forced;
      end

      // Data is applied only to bursts that succeed
      if (!aw_any_error && commit_at_b) begin
        held.push_back('{burst.order, first, beat.data, beat.strb});
      end else if (!aw_any_error) begin
        mem.write_line(first, beat.data, beat.strb);
      end
      wr_beats[burst.id]++;
      aw_beats_taken++;

      if (is_last) begin
        burst.due    = cycle + 64'(pick_latency(wr_latency_min, wr_latency_max));
        burst.forced = aw_any_error ? aw_error_resp : RESP_OKAY;
        b_queue[burst.id].push_back(burst);
        void'(aw_queue.pop_front());
        aw_beats_taken = 0;
        aw_any_error   = 1'b0;
        aw_error_resp  = RESP_OKAY;
      end
    end
  endfunction

  // Writes the held beats of a burst once its response is taken, or drops
  // them after an error. Bursts of different IDs thus land in the order of
  // their responses, not of their data.
  function automatic void commit_burst(input logic [31:0] order, input logic [1:0] resp);
    bit found = 1'b0;
    for (int n = 0; n < held.size(); n++) begin
      if (held[n].order != order) continue;
      if (resp == RESP_OKAY) mem.write_line(held[n].addr, held[n].data, held[n].strb);
      found = 1'b1;
      held.delete(n);
      n--;
    end
    if (found && resp == RESP_OKAY) held_bursts++;
    if (found && resp != RESP_OKAY) held_dropped++;
  endfunction

  initial begin
    awready <= 1'b0;
    wready  <= 1'b0;
    bvalid  <= 1'b0;
    bid     <= '0;
    bresp   <= RESP_OKAY;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        awready <= 1'b0;
        wready  <= 1'b0;
        bvalid  <= 1'b0;
        continue;
      end

      // Request stability
      if (aw_hold) begin
        if (!awvalid) fail("AW valid dropped before ready");
        if ({awid, awaddr, awlen, awsize, awburst, awcache, awprot} != aw_prev) begin
          fail("AW payload changed while waiting for ready");
        end
      end
      aw_hold = awvalid && !awready;
      aw_prev = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      if (w_hold) begin
        if (!wvalid) fail("W valid dropped before ready");
        if ({wdata, wstrb, wlast} != w_prev) fail("W payload changed while waiting for ready");
      end
      w_hold = wvalid && !wready;
      w_prev = {wdata, wstrb, wlast};

      // Address accepted
      if (awvalid && awready) begin
        burst_t burst;
        check_request("AW", awid, longint'(awaddr), awlen, awsize, awburst, awcache, awprot);
        if (wr_outstanding >= MAX_OUTSTANDING) begin
          fail($sformatf("more than %0d write bursts outstanding", MAX_OUTSTANDING));
        end
        burst.id     = awid;
        burst.addr   = 64'(awaddr);
        burst.beats  = 9'(awlen) + 9'd1;
        burst.due    = 0;
        burst.order  = order_counter;
        burst.forced = count_error(1'b1, awid);
        burst.asked  = cycle;
        order_counter++;
        aw_queue.push_back(burst);
        aw_accepted++;
        wr_bursts[awid]++;
        if (int'(awid) == aw_pause_id && wr_bursts[awid] == aw_pause_after) begin
          aw_stall = aw_pause_cycles;
        end
        wr_outstanding++;
        if (wr_outstanding > wr_peak) wr_peak = wr_outstanding;
      end

      // Data accepted
      if (wvalid && wready) begin
        w_queue.push_back('{wdata, wstrb, wlast});
        w_beat_total++;
        if (w_burst_beat == 0) w_started++;
        w_burst_beat = wlast ? 0 : w_burst_beat + 1;
        if (w_queue.size() > 4 * MAX_BEATS * MAX_OUTSTANDING) begin
          fail("W data far ahead of write addresses");
        end
      end
      take_write_beats();

      // Response taken
      if (bvalid && bready) begin
        b_count[bid]++;
        last_b_cycle[bid] = cycle;
        last_b_resp[bid]  = bresp;
        b_log[bid].push_back('{asked: b_queue[bid][0].asked, when: cycle,
                             beats: b_queue[bid][0].beats});
        if (commit_at_b) commit_burst(b_queue[bid][0].order, bresp);
        void'(b_queue[bid].pop_front());
        wr_outstanding--;
      end

      // Next response
      if (!bvalid || bready) begin
        int unsigned id;
        if (channel_go(b_stall, 100 - gap_pct) && choose_response(id)) begin
          bvalid <= 1'b1;
          bid    <= ID_W'(id);
          bresp  <= b_queue[id][0].forced;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Write address after its data
      if (aw_wait_w) begin
        bit data_seen;
        data_seen = w_started > aw_accepted ||
            (w_started == aw_accepted && wvalid && !wready && w_burst_beat == 0);
        aw_waited = awvalid && !data_seen ? aw_waited + 1 : 0;
        if (aw_waited > aw_wait_max) begin
          fail($sformatf(
               "AW id %0d at %012h waited %0d cycles with AWREADY low and no W beat of its burst",
               awid,
               awaddr,
               aw_wait_max
               ));
        end
        awready <= data_seen && channel_go(aw_stall, ready_pct);
      end else begin
        awready <= channel_go(aw_stall, ready_pct);
      end

      // Write data after its address. Together with the address waiting for
      // data, a W burst waits only for AWVALID of its address, because each
      // side waiting for the other's handshake would never end.
      if (w_wait_aw) begin
        bit address_seen;
        address_seen = w_burst_beat != 0 || aw_accepted > w_started ||
            (aw_wait_w && awvalid && aw_accepted == w_started);
        if (wvalid && !address_seen) begin
          if (w_waited == 0) w_waits++;
          w_waited++;
        end else begin
          w_waited = 0;
        end
        if (w_waited > aw_wait_max) begin
          fail($sformatf(
               "W burst %0d waited %0d cycles with WREADY low and no AW of its burst",
               w_started,
               aw_wait_max
               ));
        end
        wready <= address_seen && channel_go(w_stall, w_ready_pct);
      end else begin
        wready <= channel_go(w_stall, w_ready_pct);
      end
    end
  end

endmodule
