// =============================================================================
// ptd_dma_tb_mem.sv : AXI4 memory model with latency and errors
// =============================================================================

module ptd_dma_tb_mem
  import ptd_pkg::*;
  import ptd_dma_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  logic [  AXI_ID_W-1:0] m_axi_awid,
    input  logic [    ADDR_W-1:0] m_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    input  logic [AXI_DATA_W-1:0] m_axi_wdata,
    input  logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input  logic                  m_axi_wlast,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_bid,
    output logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_arid,
    input  logic [    ADDR_W-1:0] m_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready,
    output logic [  AXI_ID_W-1:0] m_axi_rid,
    output logic [AXI_DATA_W-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast
);

  typedef struct {
    u64          addr;
    int unsigned beats;
    int unsigned beat;
    u64          due;
    logic [1:0]  resp;
    int unsigned id;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  // Write transfers of each client from their first AW request until their
  // bursts are answered and the client has taken its response
  typedef struct {
    u64          addr;
    int unsigned len;
    u64          next;
    int unsigned requested;
    int unsigned answered;
    bit          failed;
    bit          early;
    int unsigned late;
  } track_t;

  burst_t      reads         [   AXI_IDS] [$];
  burst_t      writes        [         $];
  burst_t      responses     [   AXI_IDS] [$];
  w_beat_t     w_beats       [         $];
  int          read_id;
  int          resp_id;
  int unsigned aw_taken;
  int unsigned w_started;
  bit          w_in_burst;
  track_t      tracks        [WR_CLIENTS] [$];
  bit          aw_waiting;
  bit          early_behind  [WR_CLIENTS];
  int unsigned aw_stall_left;

  function automatic u64 due_after_latency();
    return cycle + u64'(pick(latency_min, latency_max));
  endfunction

  // Oldest due head, or a random due head when responses are reordered
  function automatic int choose(bit shuffle, bit use_reads);
    int          chosen;
    int unsigned seen;
    u64          oldest;
    chosen = -1;
    seen   = 0;
    oldest = '1;
    for (int id = 0; id < AXI_IDS; id++) begin
      burst_t head;
      if (use_reads ? reads[id].size() == 0 : responses[id].size() == 0) continue;
      head = use_reads ? reads[id][0] : responses[id][0];
      if (head.due > cycle) continue;
      seen++;
      if (shuffle ? pick(1, seen) == 1 : head.due < oldest) begin
        chosen = id;
        oldest = head.due;
      end
    end
    return chosen;
  endfunction

  // ===========================================================================
  // Read channels
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reads[id]) reads[id].delete();
      read_id = -1;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        burst.addr  = u64'(m_axi_araddr);
        burst.beats = int'(m_axi_arlen) + 1;
        burst.beat  = 0;
        burst.due   = due_after_latency();
        burst.resp  = RESP_OKAY;
        burst.id    = int'(m_axi_arid);
        reads[m_axi_arid].push_back(burst);
        if (burst.id < RD_CLIENTS && in_ranges(closed_reads[burst.id], burst.addr)) begin
          fail($sformatf("read ID %0d burst at %h after its transfer failed", burst.id, burst.addr
               ));
        end
      end
      m_axi_arready <= chance(ar_ready_pct);

      if (m_axi_rvalid && m_axi_rready) begin
        reads[read_id][0].beat++;
        if (reads[read_id][0].beat == reads[read_id][0].beats) begin
          void'(reads[read_id].pop_front());
          read_id = -1;
        end
      end

      // Beats of different IDs interleave when reordering is on
      if (!m_axi_rvalid || m_axi_rready) begin
        if (read_id < 0 || (reorder && chance(25))) begin
          read_id = choose(reorder, 1'b1);
        end
        if (read_id >= 0 && chance(r_valid_pct)) begin
          burst_t                  burst;
          u64                      beat_addr;
          logic   [AXI_DATA_W-1:0] beat;
          burst     = reads[read_id][0];
          beat_addr = burst.addr + u64'(burst.beat * BEAT_BYTES);
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            beat[lane*8+:8] = peek(beat_addr + u64'(lane));
          end
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= AXI_ID_W'(read_id);
          m_axi_rdata  <= beat;
          m_axi_rresp  <= window_resp(beat_addr, beat_addr + u64'(BEAT_BYTES));
          m_axi_rlast  <= (burst.beat + 1 == burst.beats);
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================
  // W beats queue up and are matched to AW bursts in order, so W can come
  // first. An erroring burst leaves memory untouched.
  function automatic void write_beat(w_beat_t beat);
    burst_t burst;
    u64     beat_addr;
    burst     = writes[0];
    beat_addr = burst.addr + u64'(burst.beat * BEAT_BYTES);
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (beat.strb[lane]) begin
        u64 addr;
        addr = beat_addr + u64'(lane);
        if (burst.id >= WR_CLIENTS || !in_ranges(open_writes[burst.id], addr)) begin
          fail($sformatf("write ID %0d strobes byte %h outside its transfer", burst.id, addr));
        end else if (burst.resp == RESP_OKAY) begin
          mem[addr] = beat.data[lane*8+:8];
        end
      end
    end
    burst.beat++;
    if (beat.last != (burst.beat == burst.beats)) begin
      fail($sformatf("WLAST %0d on beat %0d of %0d", beat.last, burst.beat, burst.beats));
    end
    if (beat.last) begin
      burst.due = due_after_latency();
      responses[burst.id].push_back(burst);
      void'(writes.pop_front());
    end else begin
      writes[0] = burst;
    end
  endfunction

  // ===========================================================================
  // Write order behind a failed transfer
  // ===========================================================================
  // Transfer whose beats hold addr, from a list of ranges
  function automatic int holding(const ref range_t ranges[$], input u64 addr);
    foreach (ranges[i]) begin
      u64 low;
      u64 high;
      low  = beat_floor(ranges[i].addr);
      high = ranges[i].addr + u64'(ranges[i].len);
      if (addr >= low && addr < high) return i;
    end
    return -1;
  endfunction

  function automatic int find_track(int unsigned id, u64 addr);
    foreach (tracks[id][i]) begin
      u64 low;
      u64 high;
      low  = beat_floor(tracks[id][i].addr);
      high = tracks[id][i].addr + u64'(tracks[id][i].len);
      if (addr >= low && addr < high) return i;
    end
    return -1;
  endfunction

  function automatic string track_name(int unsigned id, int index);
    return $sformatf("write ID %0d transfer %h+%0d", id, tracks[id][index].addr,
                     tracks[id][index].len);
  endfunction

  // A burst counts as requested in the first cycle of its AWVALID. Bursts of
  // one ID follow their transfers in order, each split as section 2.4 gives.
  // At most one burst of a failed transfer follows its error, and when the
  // error came before its last burst, no later transfer of the ID starts
  // until every requested burst of it is answered.
  function automatic void request_burst(int unsigned id, u64 addr, int unsigned beats);
    int          open;
    int          index;
    u64          base;
    int unsigned expect_beats;
    track_t      track;
    string       name;
    open = holding(open_writes[id], addr);
    if (open < 0) begin
      fail($sformatf("write ID %0d burst at %h belongs to no open transfer", id, addr));
      return;
    end
    index = find_track(id, addr);
    if (index < 0) begin
      track.addr      = open_writes[id][open].addr;
      track.len       = open_writes[id][open].len;
      track.next      = beat_floor(track.addr);
      track.requested = 0;
      track.answered  = 0;
      track.failed    = 1'b0;
      track.early     = 1'b0;
      track.late      = 0;
      tracks[id].push_back(track);
      index = tracks[id].size() - 1;
      if (early_behind[id]) held_starts[id]++;
      early_behind[id] = 1'b0;
    end
    name = track_name(id, index);

    // Older transfers of the ID
    for (int i = 0; i < index; i++) begin
      track_t older;
      string  older_name;
      older      = tracks[id][i];
      older_name = track_name(id, i);
      if (!older.failed && older.next < older.addr + u64'(older.len)) begin
        fail($sformatf(
             "%s: burst at %h requested before %s issued its last burst", name, addr, older_name));
      end else if (older.early && older.answered != older.requested) begin
        fail($sformatf(
             "%s: burst at %h requested with %0d of %0d bursts of failed %s open, expected 0",
             name,
             addr,
             older.requested - older.answered,
             older.requested,
             older_name
             ));
      end
    end

    // Later transfers of the ID
    for (int i = index + 1; i < tracks[id].size(); i++) begin
      string later_name;
      later_name = track_name(id, i);
      if (tracks[id][i].requested != 0) begin
        fail($sformatf(
             "%s: burst at %h requested after a burst of the later %s", name, addr, later_name));
      end
    end

    // Split and place of the burst
    track        = tracks[id][index];
    base         = beat_floor(addr);
    expect_beats = burst_beats(track.next, track.addr + u64'(track.len));
    if (base != track.next || beats != expect_beats) begin
      fail($sformatf(
           "%s: burst %0d at %h with %0d beats, expected %h with %0d beats",
           name,
           track.requested,
           base,
           beats,
           track.next,
           expect_beats
           ));
    end
    track.next = base + u64'(beats * BEAT_BYTES);
    track.requested++;
    if (track.failed) begin
      track.late++;
      late_bursts[id]++;
      if (track.late > 1) begin
        fail($sformatf(
             "%s: burst at %h is burst %0d requested after its error, expected at most 1",
             name,
             base,
             track.late
             ));
      end
    end
    tracks[id][index] = track;
  endfunction

  function automatic void answer_burst(int unsigned id, u64 addr, logic [1:0] resp);
    int index;
    index = find_track(id, addr);
    if (index < 0) begin
      fail($sformatf("write ID %0d response for burst at %h of no tracked transfer", id, addr));
      return;
    end
    tracks[id][index].answered++;
    if (resp != RESP_OKAY && !tracks[id][index].failed) begin
      tracks[id][index].failed = 1'b1;
      if (tracks[id][index].next < tracks[id][index].addr + u64'(tracks[id][index].len)) begin
        tracks[id][index].early = 1'b1;
        early_fails[id]++;
        early_behind[id] = 1'b1;
      end
    end
  endfunction

  // A transfer leaves once all its bursts are answered and the client has
  // taken its response
  function automatic void retire_tracks();
    tracked_writes = 0;
    for (int id = 0; id < WR_CLIENTS; id++) begin
      while (tracks[id].size() != 0) begin
        bit open;
        open = holding(open_writes[id], tracks[id][0].addr) >= 0;
        if (open || tracks[id][0].answered != tracks[id][0].requested) break;
        void'(tracks[id].pop_front());
      end
      tracked_writes += tracks[id].size();
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      w_beats.delete();
      foreach (responses[id]) responses[id].delete();
      foreach (tracks[id]) tracks[id].delete();
      foreach (early_behind[id]) early_behind[id] = 1'b0;
      tracked_writes = 0;
      aw_waiting     = 1'b0;
      aw_stall_left  = 0;
      resp_id        = -1;
      aw_taken       = 0;
      w_started      = 0;
      w_in_burst     = 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Requests first, so that a burst rising in the cycle of an error
      // response counts as requested before it
      if (m_axi_awvalid && !aw_waiting && int'(m_axi_awid) < WR_CLIENTS) begin
        request_burst(int'(m_axi_awid), u64'(m_axi_awaddr), int'(m_axi_awlen) + 1);
      end
      aw_waiting = m_axi_awvalid && !m_axi_awready;

      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.addr  = u64'(m_axi_awaddr);
        burst.beats = int'(m_axi_awlen) + 1;
        burst.beat  = 0;
        burst.due   = 0;
        burst.resp  = window_resp(burst.addr, burst.addr + u64'(burst.beats * BEAT_BYTES));
        burst.id    = int'(m_axi_awid);
        writes.push_back(burst);
        aw_taken++;
        if (burst.id < WR_CLIENTS && burst.resp == RESP_OKAY) begin
          issued_ok[burst.id].push_back('{addr: beat_floor(burst.addr),
                                        len: burst.beats * BEAT_BYTES});
        end
        if (burst.resp != RESP_OKAY) aw_stall_left = aw_error_stall;
        if (burst.id < WR_CLIENTS && in_ranges(closed_writes[burst.id], burst.addr)) begin
          fail($sformatf("write ID %0d burst at %h after its transfer failed", burst.id, burst.addr
               ));
        end
      end
      if (aw_stall_left != 0) begin
        m_axi_awready <= 1'b0;
        aw_stall_left--;
      end else if (!aw_after_w) begin
        m_axi_awready <= chance(aw_ready_pct);
      end

      if (m_axi_wvalid && m_axi_wready) begin
        if (!w_in_burst) w_started++;
        w_in_burst = !m_axi_wlast;
        if (aw_taken < w_started) w_early_beats++;
        w_beats.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
      end
      while (writes.size() != 0 && w_beats.size() != 0) begin
        write_beat(w_beats.pop_front());
      end

      if (aw_after_w) begin
        m_axi_awready <= (aw_taken < w_started);
        m_axi_wready  <= 1'b1;
      end else begin
        m_axi_wready <= chance(w_ready_pct) && (writes.size() != 0);
      end

      if (m_axi_bvalid && m_axi_bready) begin
        if (resp_id < WR_CLIENTS) answer_burst(resp_id, responses[resp_id][0].addr, m_axi_bresp);
        void'(responses[resp_id].pop_front());
      end
      retire_tracks();

      if (!m_axi_bvalid || m_axi_bready) begin
        resp_id = choose(reorder, 1'b0);
        if (resp_id >= 0 && chance(b_valid_pct)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= AXI_ID_W'(resp_id);
          m_axi_bresp  <= responses[resp_id][0].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
