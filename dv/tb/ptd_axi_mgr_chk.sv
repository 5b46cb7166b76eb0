// =============================================================================
// ptd_axi_mgr_chk.sv : burst and transfer rules of the AXI4 manager
// =============================================================================

module ptd_axi_mgr_chk
  import ptd_tb_pkg::*;
  import ptd_top_bus_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic     clk,
    input logic     rst_n,
    input axi_req_t req,
    input axi_rsp_t rsp
);

  localparam int unsigned ID_W = AXI_ID_W;
  localparam int unsigned DATA_W = AXI_DATA_W;
  localparam int unsigned STRB_W = AXI_STRB_W;
  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned MAX_BEATS = 32;
  localparam longint unsigned PAGE_BYTES = 4096;
  localparam int unsigned RD = 0;
  localparam int unsigned WR = 1;
  localparam int unsigned DESC_BEATS = DESC_BYTES / STRB_W;
  localparam int unsigned OPEN_WAIT = 2000;
  localparam int unsigned DESC_READS = 4;
  localparam int unsigned DESC_READ_BEATS = 8 * DESC_BEATS;
  localparam int unsigned WRITE_RECORDS = 8;
  localparam int unsigned W_LEAD = 2;

  localparam int unsigned READ_SLOTS = 4;
  localparam int unsigned SLOT_INPUT = 0;
  localparam int unsigned SLOT_HARQ_FIRST = 1;
  localparam int unsigned SLOT_HARQ_SECOND = 2;
  localparam int unsigned SLOT_TABLE = 3;

  typedef logic [STRB_W-1:0] strb_t;

  // Accepted write beat awaiting its address
  typedef struct packed {
    strb_t             strb;
    logic              last;
    logic [DATA_W-1:0] data;
  } wbeat_t;

  typedef enum logic [1:0] {
    WB_NONE,
    WB_WAIT,
    WB_RUNNING,
    WB_DONE
  } wb_state_t;

  // Decode job between its descriptor and its record, with the start of each
  // read transfer it has yet to request
  typedef struct packed {
    logic [31:0]                 number;
    logic [31:0]                 tag;
    logic [63:0]                 harq_start;
    logic [63:0]                 harq_stop;
    logic [READ_SLOTS-1:0][63:0] read_start;
    logic [READ_SLOTS-1:0]       read_due;
    logic [READ_SLOTS-1:0][31:0] read_serial;
    wb_state_t                   wb_state;
    logic [31:0]                 wb_serial;
    logic [63:0]                 wb_next;
    logic [63:0]                 wb_at;
  } dec_job_t;

  // Read of a later job requested before the write-back of an earlier job on
  // its HARQ buffer started
  typedef struct packed {
    logic [31:0]     earlier;
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    logic [63:0]     requested;
  } wb_wait_t;

  // Buffer named by a received descriptor
  typedef struct packed {
    logic [63:0] start;
    logic [31:0] bytes;
  } buffer_t;

  // Issued burst awaiting its response
  typedef struct packed {
    logic [31:0] serial;
    logic [8:0]  beats;
    logic [63:0] addr;
  } issued_t;

  // Accepted write address awaiting its data
  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    logic [8:0]      beats;
    logic [63:0]     start;
    logic [63:0]     stop;
    logic            known;
  } wburst_t;

  // Two transfers of one job that follow each other on one read ID. A
  // transfer with no second part has zero second bytes.
  typedef struct packed {
    logic [ID_W-1:0] id;
    buffer_t         first;
    buffer_t         second;
  } pair_t;

  // ===========================================================================
  // State
  // ===========================================================================
  buffer_t                            pending         [  2] [IDS] [$];
  buffer_t                            candidates      [  2] [IDS] [$];
  issued_t                            issued          [  2] [IDS] [$];
  wburst_t                            aw_queue        [  $];
  wbeat_t                             w_queue         [  $];

  // W bursts begun and addresses accepted, for the lead of W over AW
  int unsigned                        w_begun;
  int unsigned                        aw_taken;
  bit                                 w_first;
  int unsigned                        w_lead_peak;
  dec_job_t                           dec_jobs        [  $];
  wb_wait_t                           wb_waits        [  $];
  int unsigned                        dec_numbers;
  int unsigned                        w_beat;

  // Transfer in progress per direction and ID
  bit                                 open            [  2] [IDS];
  bit                                 may_close       [  2] [IDS];
  longint unsigned                    xfer_start      [  2] [IDS];
  longint unsigned                    xfer_stop       [  2] [IDS];
  longint unsigned                    next_addr       [  2] [IDS];
  int unsigned                        serial          [  2] [IDS];
  bit                                 xfer_failed     [  2] [IDS];
  longint unsigned                    failed_at       [  2] [IDS];
  int unsigned                        late_bursts     [  2] [IDS];

  // Write transfer that failed before its last burst was issued
  bit                                 wr_hold         [IDS];
  int unsigned                        wr_hold_serial  [IDS];

  // Bursts of failed transfers over the run: transfers that failed with
  // bursts left, bursts accepted after the error that were requested by its
  // cycle, bursts requested later, and held write transfers
  int unsigned                        cut_short       [  2];
  int unsigned                        waiting_bursts  [  2];
  int unsigned                        later_bursts    [  2];
  int unsigned                        later_peak;
  int unsigned                        holds_released;

  // Cycle in which the current request valid was first seen
  longint unsigned                    ar_since;
  longint unsigned                    aw_since;
  bit                                 ar_waiting;
  bit                                 aw_waiting;

  // Descriptor assembly from R beats of the fetch ID
  bit                                 desc_ok;
  logic            [8*DESC_BYTES-1:0] desc_bits;
  int unsigned                        rd_beat         [IDS];

  // Descriptor reads: the read of each outstanding ID 0 burst, in order
  int unsigned                        desc_read_of    [  $];
  int unsigned                        desc_reads;
  int unsigned                        desc_reads_peak;
  longint unsigned                    desc_last_end;
  int unsigned                        desc_last_beats;
  int unsigned                        desc_last_parts;

  // Read pairs of the jobs seen, and the previous transfer of each ID
  pair_t                              pairs           [  $];
  buffer_t                            pair_prev       [IDS] [  $];
  bit                                 pair_prev_valid [IDS];
  bit                                 pair_prev_failed[IDS];
  bit                                 pair_error      [IDS];
  int unsigned                        pairs_seen      [IDS];

  int unsigned                        transfers       [  2];
  bit                                 trace;
  int unsigned                        descriptors;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic longint unsigned beat_of(input longint unsigned addr);
    return addr & ~longint'(STRB_W - 1);
  endfunction

  function automatic longint unsigned beat_end(input longint unsigned stop);
    return (stop + STRB_W - 1) & ~longint'(STRB_W - 1);
  endfunction

  function automatic string dir_name(input int unsigned dir);
    return dir == RD ? "AR" : "AW";
  endfunction

  // Client IDs of the build
  function automatic bit id_legal(input int unsigned dir, input int unsigned id);
    if (dir == RD) begin
      case (id)
        RID_DESC, RID_INPUT: return 1'b1;
        RID_HARQ:            return HARQ_EN;
        RID_TABLE:           return TABLE_EN;
        RID_ENC:             return ENCODER_EN;
        default:             return 1'b0;
      endcase
    end
    case (id)
      WID_HARQ:          return HARQ_EN;
      WID_HARD, WID_CPL: return 1'b1;
      WID_SOFT:          return SOFT_OUT_EN;
      WID_ENC:           return ENCODER_EN;
      default:           return 1'b0;
    endcase
  endfunction

  // Data transfers carry a buffer of a descriptor; fetches and records do not
  function automatic bit is_data(input int unsigned dir, input int unsigned id);
    return !(dir == RD && id == RID_DESC) && !(dir == WR && id == WID_CPL);
  endfunction

  function automatic void add_buffer(input int unsigned dir, input int unsigned id,
                                     input logic [63:0] start, input longint unsigned bytes);
    if (bytes == 0) return;
    pending[dir][id].push_back('{start, 32'(bytes)});
  endfunction

  // First position of the HARQ read of a combining job: the start of the
  // decoder sub-window that holds K0
  function automatic longint unsigned subwindow_start(input longint unsigned step,
                                                      input longint unsigned steps);
    longint unsigned window_start = (step / steps) * steps;
    return window_start + 32 * ((step - window_start) / 32);
  endfunction

  function automatic longint unsigned harq_split(input longint unsigned k, input longint unsigned m,
                                                 input longint unsigned k0,
                                                 input longint unsigned windows);
    longint unsigned count = (windows != 0) ? windows : ((k % 16 == 0) ? 8 : 4);
    longint unsigned steps = k / count;
    if (k0 < k) return subwindow_start(k0, steps);
    if (k0 < k + 2 * m) return k;
    if (k0 < 3 * k + 2 * m) return k + 2 * m + 2 * subwindow_start((k0 - k - 2 * m) / 2, steps);
    return 3 * k + 2 * m;
  endfunction

  // Buffers that the job of a received descriptor can move
  function automatic void add_descriptor(input logic [8*DESC_BYTES-1:0] bits);
    logic            [ 3:0] op = bits[8*'h04+:4];
    longint unsigned        k = longint'(bits[8*'h04+8+:13]);
    longint unsigned        m = longint'(bits[8*'h04+28+:2]);
    logic                   table_mode = bits[8*'h04+31];
    logic            [ 1:0] harq_mode = bits[8*'h08+8+:2];
    logic                   soft_out = bits[8*'h08+12];
    longint unsigned        e = longint'(bits[8*'h10+:16]);
    logic            [63:0] in_addr = bits[8*'h20+:64];
    logic            [63:0] harq_addr = bits[8*'h28+:64];
    logic            [63:0] table_addr = bits[8*'h30+:64];
    logic            [63:0] out_addr = bits[8*'h38+:64];
    logic            [63:0] soft_addr = bits[8*'h40+:64];
    longint unsigned        k0 = longint'(bits[8*'h10+16+:15]);
    longint unsigned        windows = longint'(bits[8*'h04+24+:4]);
    longint unsigned        split;
    dec_job_t               job;
    descriptors++;
    if (trace) begin
      note($sformatf(
           "descriptor op %0d: in %012h, HARQ %012h, table %012h, out %012h, soft %012h",
           op,
           in_addr,
           harq_addr,
           table_addr,
           out_addr,
           soft_addr
           ));
    end
    if (op == 4'(OP_DECODE)) begin
      if (table_mode) add_buffer(RD, RID_TABLE, table_addr, 2 * k);
      add_buffer(RD, RID_INPUT, in_addr, e);
      if (harq_mode == 2'd2) begin
        split = harq_split(k, m, k0, windows);
        if (trace) note($sformatf("HARQ read split at P = %0d (K0 %0d)", split, k0));
        add_buffer(RD, RID_HARQ, harq_addr + split, 3 * k + 4 * m - split);
        add_buffer(RD, RID_HARQ, harq_addr, split);
        pairs.push_back('{ID_W'(RID_HARQ), '{harq_addr + split, 32'(3 * k + 4 * m - split)},
                        '{harq_addr, 32'(split)}});
      end
      if (harq_mode == 2'd1 || harq_mode == 2'd2) begin
        add_buffer(WR, WID_HARQ, harq_addr, 3 * k + 4 * m);
      end
      add_buffer(WR, WID_HARD, out_addr, (k + 7) / 8);
      if (soft_out) add_buffer(WR, WID_SOFT, soft_addr, k);

      job            = '0;
      job.number     = dec_numbers++;
      job.tag        = bits[31:0];
      job.read_start = '0;
      job.read_due   = '0;
      job.wb_state   = WB_NONE;
      if (e != 0) begin
        job.read_start[SLOT_INPUT] = in_addr;
        job.read_due[SLOT_INPUT]   = 1'b1;
      end
      if (table_mode) begin
        job.read_start[SLOT_TABLE] = table_addr;
        job.read_due[SLOT_TABLE]   = k != 0;
      end
      if (harq_mode == 2'd1 || harq_mode == 2'd2) begin
        job.harq_start = harq_addr;
        job.harq_stop  = harq_addr + 3 * k + 4 * m;
        job.wb_state   = WB_WAIT;
      end
      if (harq_mode == 2'd2) begin
        job.read_start[SLOT_HARQ_FIRST]  = harq_addr + split;
        job.read_due[SLOT_HARQ_FIRST]    = 3 * k + 4 * m > split;
        job.read_start[SLOT_HARQ_SECOND] = harq_addr;
        job.read_due[SLOT_HARQ_SECOND]   = split != 0;
      end
      dec_jobs.push_back(job);
    end else if (op == 4'(OP_ENCODE)) begin
      add_buffer(RD, RID_ENC, in_addr, (k + 7) / 8);
      if (table_mode) add_buffer(RD, RID_ENC, table_addr, 2 * k);
      pairs.push_back('{ID_W'(RID_ENC), '{in_addr, 32'((k + 7) / 8)},
                      '{table_addr, table_mode ? 32'(2 * k) : 32'd0}});
      add_buffer(WR, WID_ENC, out_addr, (e + 7) / 8);
    end
  endfunction

  // Buffers of received descriptors that start in the beat of a first
  // burst. Jobs can share a buffer start with different lengths, so every
  // one stays a candidate until the bursts tell them apart.
  function automatic void find_candidates(input int unsigned dir, input int unsigned id,
                                          input longint unsigned addr);
    candidates[dir][id].delete();
    foreach (pending[dir][id][n]) begin
      if (beat_of(pending[dir][id][n].start) == beat_of(addr)) begin
        candidates[dir][id].push_back(pending[dir][id][n]);
      end
    end
  endfunction

  // Beats of a burst from its first beat within a buffer, as long as the
  // 32-beat limit, the 4 KiB boundary and the buffer end allow
  function automatic longint unsigned beats_wanted(input longint unsigned first,
                                                   input buffer_t buffer);
    longint unsigned want = (beat_end(buffer.start + buffer.bytes) - first) / STRB_W;
    longint unsigned page = (PAGE_BYTES - first % PAGE_BYTES) / STRB_W;
    if (want > MAX_BEATS) want = MAX_BEATS;
    if (page < want) want = page;
    return want;
  endfunction

  function automatic bit continues(input int unsigned dir, input int unsigned id,
                                   input longint unsigned first, input int unsigned beats);
    foreach (candidates[dir][id][n]) begin
      buffer_t buffer = candidates[dir][id][n];
      if (beat_end(buffer.start + buffer.bytes) <= first) continue;
      if (beats_wanted(first, buffer) == longint'(beats)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned outstanding_of(input int unsigned dir, input int unsigned id,
                                                 input int unsigned which);
    int unsigned count = 0;
    foreach (issued[dir][id][n]) if (issued[dir][id][n].serial == which) count++;
    return count;
  endfunction

  function automatic bit harq_written(input longint unsigned low, input longint unsigned high);
    longint unsigned first;
    foreach (issued[WR][WID_HARQ][n]) begin
      first = beat_of(issued[WR][WID_HARQ][n].addr);
      if (first < high && low < first + longint'(issued[WR][WID_HARQ][n].beats) * STRB_W) begin
        return 1'b1;
      end
    end
    if (open[WR][WID_HARQ] && !xfer_failed[WR][WID_HARQ] && !may_close[WR][WID_HARQ]) begin
      if (next_addr[WR][WID_HARQ] < high && low < beat_end(xfer_stop[WR][WID_HARQ])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_all();
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < IDS; i++) begin
        issued[d][i].delete();
        open[d][i]        = 1'b0;
        may_close[d][i]   = 1'b0;
        xfer_failed[d][i] = 1'b0;
        late_bursts[d][i] = 0;
      end
    end
    for (int i = 0; i < IDS; i++) begin
      wr_hold[i] = 1'b0;
      rd_beat[i] = 0;
    end
    aw_queue.delete();
    w_queue.delete();
    w_begun  = 0;
    aw_taken = 0;
    w_first  = 1'b1;
    dec_jobs.delete();
    wb_waits.delete();
    w_beat     = 0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    desc_ok    = 1'b1;
    desc_read_of.delete();
    desc_reads      = 0;
    desc_last_end   = '1;
    desc_last_beats = 0;
    desc_last_parts = 0;
    for (int i = 0; i < IDS; i++) begin
      pair_prev[i].delete();
      pair_prev_valid[i]  = 1'b0;
      pair_prev_failed[i] = 1'b0;
      pair_error[i]       = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Descriptor reads in flight
  // ===========================================================================
  // A read of up to eight descriptors that crosses a 4 KiB boundary is issued
  // as two bursts, the second at the boundary where the first ends. Such a
  // pair counts as one read, and so does a separate read that happens to
  // start at that boundary, so the count can only be low.
  function automatic int unsigned reads_in_flight();
    int unsigned count = 0;
    foreach (desc_read_of[n]) begin
      if (n == 0 || desc_read_of[n] != desc_read_of[n-1]) count++;
    end
    return count;
  endfunction

  function automatic void take_desc_read(input longint unsigned addr, input int unsigned beats);
    bit continued = addr == desc_last_end && addr % PAGE_BYTES == 0 && desc_last_parts == 1 &&
        desc_last_beats + beats <= DESC_READ_BEATS;
    if (!continued) begin
      desc_reads++;
      desc_last_beats = 0;
      desc_last_parts = 0;
    end
    desc_last_end = addr + longint'(beats) * STRB_W;
    desc_last_beats += beats;
    desc_last_parts++;
    desc_read_of.push_back(desc_reads);
    if (reads_in_flight() > desc_reads_peak) desc_reads_peak = reads_in_flight();
    if (reads_in_flight() > DESC_READS) begin
      fail($sformatf(
           "AR id %0d burst at %012h: %0d descriptor reads in flight, at most %0d",
           RID_DESC,
           addr,
           reads_in_flight(),
           DESC_READS
           ));
    end
  endfunction

  // ===========================================================================
  // Read pairs
  // ===========================================================================
  // A split HARQ read issues the Ncb - P bytes at HARQ_ADDR + P first and the
  // P bytes at HARQ_ADDR second, both on ID 2. A table-mode encode job reads
  // its table on ID 4 directly after its input. Transfers are told apart by
  // their start beat and length, so a buffer that plays two roles is not
  // judged.
  function automatic bit pair_part(input buffer_t buffer, input pair_t pair, input int unsigned id,
                                   input int unsigned part);
    buffer_t want = (part == 1) ? pair.first : pair.second;
    return int'(pair.id) == id && want.bytes != 0 && buffer == want;
  endfunction

  function automatic bit any_part(input buffer_t buffers[$], input int unsigned id,
                                  input int unsigned part);
    foreach (buffers[n]) begin
      foreach (pairs[j]) if (pair_part(buffers[n], pairs[j], id, part)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every buffer is the first part of a pair with a second part, and nothing
  // else
  function automatic bit only_first_parts(input buffer_t buffers[$], input int unsigned id);
    bit first;
    if (buffers.size() == 0) return 1'b0;
    foreach (buffers[n]) begin
      first = 1'b0;
      foreach (pairs[j]) begin
        if (pair_part(buffers[n], pairs[j], id, 2)) return 1'b0;
        if (pair_part(buffers[n], pairs[j], id, 1)) begin
          if (pairs[j].second.bytes == 0) return 1'b0;
          first = 1'b1;
        end
      end
      if (!first) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Some job has its first part among the previous buffers and its second
  // among the current ones
  function automatic bit pair_of(input buffer_t previous[$], input buffer_t current[$],
                                 input int unsigned id);
    bit first;
    bit second;
    foreach (pairs[j]) begin
      first  = 1'b0;
      second = 1'b0;
      foreach (previous[n]) if (pair_part(previous[n], pairs[j], id, 1)) first = 1'b1;
      foreach (current[n]) if (pair_part(current[n], pairs[j], id, 2)) second = 1'b1;
      if (first && second) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string pair_name(input int unsigned id);
    return id == RID_HARQ ? "second part of a split HARQ read" : "table read of an encode job";
  endfunction

  // Buffers of the last transfer of the ID that end where it ended
  function automatic void close_pair_transfer(input int unsigned id);
    pair_prev[id].delete();
    pair_prev_failed[id] = xfer_failed[RD][id];
    foreach (candidates[RD][id][n]) begin
      buffer_t buffer = candidates[RD][id][n];
      if (pair_prev_failed[id] || beat_end(buffer.start + buffer.bytes) == next_addr[RD][id]) begin
        pair_prev[id].push_back(buffer);
      end
    end
  endfunction

  // Judges a new transfer, whose candidates are narrowed by its first burst,
  // against the one before it on the same ID. The second part may be left
  // out after an error of the job.
  function automatic void check_pair_order(input int unsigned id, input string name);
    buffer_t current[$] = candidates[RD][id];
    bit second = !any_part(current, id, 1) && any_part(current, id, 2);
    bit paired = pair_prev_valid[id] && pair_of(pair_prev[id], current, id);
    bit due = pair_prev_valid[id] && !pair_prev_failed[id] && !pair_error[id];
    string what;
    if (second) begin
      if (!paired) fail($sformatf("%s: %s without its first part before it", name, pair_name(id)));
      pairs_seen[id]++;
    end else if (due && only_first_parts(pair_prev[id], id) && !paired) begin
      what = pair_name(id);
      fail($sformatf("%s: %s due after the transfer at %012h", name, what, pair_prev[id][0].start));
    end
    pair_prev_valid[id] = 1'b1;
    pair_error[id]      = 1'b0;
  endfunction

  function automatic bit paired_id(input int unsigned dir, input int unsigned id);
    return dir == RD && (id == RID_HARQ || id == RID_ENC);
  endfunction

  // ===========================================================================
  // Address channels
  // ===========================================================================
  // A record write carries up to eight records and stays inside the
  // completion ring. The ring is the driver's copy of the set-up, reached by
  // upward name lookup. Its base and size change only while no record is in
  // flight, so the copy holds for every record write.
  function automatic void check_record_write(input string name, input longint unsigned addr,
                                             input int unsigned beats);
    longint unsigned base = u_drv.cpl_base;
    longint unsigned ring_end = base + (longint'(CPL_BYTES) << u_drv.cpl_log2);
    if (beats > WRITE_RECORDS) begin
      fail($sformatf("%s: record write of more than %0d records", name, WRITE_RECORDS));
    end
    if (addr < base || addr + longint'(beats) * CPL_BYTES > ring_end) begin
      fail($sformatf(
           "%s: record write outside the completion ring %012h to %012h", name, base, ring_end));
    end
  endfunction

  // Checks one accepted burst against the transfer of its ID and returns the
  // byte range of the buffer it belongs to (zero when unknown)
  function automatic void take_burst(input int unsigned dir, input int unsigned id,
                                     input longint unsigned addr, input int unsigned beats,
                                     input longint unsigned since, output longint unsigned start,
                                     output longint unsigned stop, output bit matched);
    buffer_t buffer;
    longint unsigned first = beat_of(addr);
    bit single;
    bit opened = 1'b0;
    string name = $sformatf("%s id %0d burst at %012h, %0d beats", dir_name(dir), id, addr, beats);
    start   = 0;
    stop    = 0;
    matched = 1'b0;
    if (trace) note(name);

    if (!id_legal(dir, id)) fail($sformatf("%s: no client of this build uses the ID", name));

    // A HARQ read waits for the last write response of every write-back to
    // the same bytes
    if (dir == RD && id == RID_HARQ && harq_written(first, first + longint'(beats) * STRB_W)) begin
      fail($sformatf("%s: HARQ write-back to these bytes not finished", name));
    end

    // Descriptor reads cover whole descriptors
    if (dir == RD && id == RID_DESC) begin
      if (addr % DESC_BYTES != 0 || beats % DESC_BEATS != 0) begin
        fail($sformatf("%s: descriptor read not on whole descriptors", name));
      end
    end

    // Completion records are whole beats
    if (dir == WR && id == WID_CPL && addr % STRB_W != 0) begin
      fail($sformatf("%s: record write not on a record boundary", name));
    end
    if (dir == WR && id == WID_CPL) check_record_write(name, addr, beats);

    if (!is_data(dir, id)) begin
      issued[dir][id].push_back('{32'd0, 9'(beats), addr});
      return;
    end

    if (open[dir][id] && may_close[dir][id] && addr != next_addr[dir][id]) open[dir][id] = 1'b0;

    // A transfer that may end here goes on only with a burst that fits one of
    // its longer candidates. Any other burst from the next beat starts a new
    // transfer, such as the first HARQ read of the next job on the buffer
    // after a second part that ends in the beat before. These checks come before
    // the count of bursts after an error, to avoid taking such a burst for a
    // later burst of a failed transfer.
    if (open[dir][id] && may_close[dir][id] && !continues(dir, id, first, beats)) begin
      open[dir][id] = 1'b0;
    end

    // Bursts of one transfer follow each other without another transfer of
    // the ID in between. An error ends the transfer, and at most one burst
    // requested after the error response may still follow.
    if (open[dir][id] && xfer_failed[dir][id]) begin
      if (addr != next_addr[dir][id]) begin
        open[dir][id] = 1'b0;
      end else if (since > failed_at[dir][id]) begin
        late_bursts[dir][id]++;
        later_bursts[dir]++;
        if (late_bursts[dir][id] > later_peak) later_peak = late_bursts[dir][id];
        if (late_bursts[dir][id] > 1) begin
          fail($sformatf(
               "%s: burst of a transfer requested %0d cycles after its error response",
               name,
               since - failed_at[dir][id]
               ));
        end
      end else begin
        waiting_bursts[dir]++;
      end
    end
    if (open[dir][id]) begin
      if (addr != next_addr[dir][id]) begin
        fail($sformatf(
             "%s: transfer of buffer %012h to %012h stopped at %012h",
             name,
             xfer_start[dir][id],
             xfer_stop[dir][id],
             next_addr[dir][id]
             ));
      end
      for (int n = candidates[dir][id].size() - 1; n >= 0; n--) begin
        buffer = candidates[dir][id][n];
        if (beat_end(buffer.start + buffer.bytes) <= first) candidates[dir][id].delete(n);
      end
    end else begin
      if (paired_id(dir, id)) close_pair_transfer(id);
      opened = 1'b1;
      find_candidates(dir, id, addr);
      if (candidates[dir][id].size() == 0) begin
        fail($sformatf("%s: starts no buffer of a received descriptor", name));
      end
      if (dir == WR && wr_hold[id]) begin
        if (outstanding_of(WR, id, wr_hold_serial[id]) != 0) begin
          fail($sformatf("%s: new transfer while bursts of the failed one await responses", name));
        end
        wr_hold[id] = 1'b0;
        holds_released++;
      end
      serial[dir][id]++;
      open[dir][id] = 1'b1;
      xfer_failed[dir][id] = 1'b0;
      transfers[dir]++;
    end
    issued[dir][id].push_back('{serial[dir][id], 9'(beats), addr});

    // Candidates that this burst length rules out
    buffer              = candidates[dir][id][0];
    xfer_start[dir][id] = buffer.start;
    xfer_stop[dir][id]  = buffer.start + longint'(buffer.bytes);
    for (int n = candidates[dir][id].size() - 1; n >= 0; n--) begin
      if (beats_wanted(first, candidates[dir][id][n]) != longint'(beats))
        candidates[dir][id].delete(n);
    end
    if (candidates[dir][id].size() == 0) begin
      fail($sformatf(
           "%s: %0d beats expected in buffer %012h to %012h",
           name,
           beats_wanted(
               first, buffer
           ),
           xfer_start[dir][id],
           xfer_stop[dir][id]
           ));
      candidates[dir][id].push_back(buffer);
    end

    // Transfer ends when every candidate ends here
    next_addr[dir][id]  = first + longint'(beats) * STRB_W;
    may_close[dir][id]  = 1'b0;
    open[dir][id]       = 1'b0;
    single              = 1'b1;
    buffer              = candidates[dir][id][0];
    xfer_start[dir][id] = buffer.start;
    xfer_stop[dir][id]  = buffer.start + longint'(buffer.bytes);
    foreach (candidates[dir][id][n]) begin
      if (beat_end(
              candidates[dir][id][n].start + candidates[dir][id][n].bytes
          ) <= next_addr[dir][id]) begin
        may_close[dir][id] = 1'b1;
      end else begin
        open[dir][id] = 1'b1;
      end
      if (candidates[dir][id][n] != buffer) single = 1'b0;
    end

    if (opened && paired_id(dir, id)) check_pair_order(id, name);

    start   = xfer_start[dir][id];
    stop    = xfer_stop[dir][id];
    matched = single;
  endfunction

  // ===========================================================================
  // Responses
  // ===========================================================================
  function automatic void take_response(input int unsigned dir, input int unsigned id,
                                        input logic [1:0] resp, input bit last_beat);
    issued_t head;
    if (issued[dir][id].size() == 0) begin
      fail($sformatf("%s response on id %0d with no burst outstanding", dir == RD ? "R" : "B", id));
      return;
    end
    head = issued[dir][id][0];
    if (dir == RD && resp != RESP_OKAY) begin
      if (id == RID_INPUT || id == RID_HARQ) pair_error[RID_HARQ] = 1'b1;
      if (id == RID_ENC) pair_error[RID_ENC] = 1'b1;
      if (id == RID_INPUT || id == RID_HARQ) drop_write_back(id, head.serial);
    end
    if (trace && resp != RESP_OKAY) begin
      note($sformatf(
           "%s id %0d: %s on burst at %012h", dir == RD ? "R" : "B", id, resp_name(resp), head.addr
           ));
    end
    if (resp != RESP_OKAY && head.serial == serial[dir][id] && !xfer_failed[dir][id]) begin
      xfer_failed[dir][id] = 1'b1;
      failed_at[dir][id]   = cycle;
      late_bursts[dir][id] = 0;
      if (open[dir][id]) cut_short[dir]++;
      if (dir == WR && open[dir][id]) begin
        wr_hold[id]        = 1'b1;
        wr_hold_serial[id] = serial[dir][id];
      end
    end
    if (last_beat) void'(issued[dir][id].pop_front());
  endfunction

  // Gathers descriptors from the beats of fetch reads
  function automatic void take_fetch_beat(input int unsigned beat, input logic [1:0] resp,
                                          input logic [DATA_W-1:0] data);
    issued_t head = issued[RD][RID_DESC][0];
    int unsigned part = int'(((head.addr / STRB_W) + beat) % DESC_BEATS);
    if (part == 0) desc_ok = 1'b1;
    if (resp != RESP_OKAY) desc_ok = 1'b0;
    desc_bits[DATA_W*part+:DATA_W] = data;
    if (part == DESC_BEATS - 1 && desc_ok) add_descriptor(desc_bits);
  endfunction

  // ===========================================================================
  // Reads behind the write-back of an earlier job on one HARQ buffer
  // ===========================================================================
  function automatic bit harq_shared(input dec_job_t earlier, input dec_job_t later);
    return earlier.wb_state != WB_NONE && later.harq_stop > later.harq_start &&
        earlier.harq_start < later.harq_stop && later.harq_start < earlier.harq_stop;
  endfunction

  function automatic string early_read(input int unsigned id, input longint unsigned addr,
                                       input longint unsigned requested, input dec_job_t earlier);
    return $sformatf(
        "AR id %0d burst at %012h requested in cycle %0d, before the last write-back response of an earlier job on HARQ buffer %012h",
        id,
        addr,
        requested,
        earlier.harq_start
    );
  endfunction

  function automatic bit slot_of_id(input int unsigned id, input int unsigned slot);
    case (slot)
      SLOT_INPUT:                        return id == RID_INPUT;
      SLOT_HARQ_FIRST, SLOT_HARQ_SECOND: return id == RID_HARQ;
      SLOT_TABLE:                        return id == RID_TABLE;
      default:                           return 1'b0;
    endcase
  endfunction

  // The first burst of a read transfer belongs to the oldest job that still
  // has a read starting in that beat. A job that skipped a read after an
  // error can take the burst of a later one, which only makes the check
  // milder.
  function automatic void take_job_read(input int unsigned id, input longint unsigned addr,
                                        input longint unsigned requested);
    int owner = -1;
    foreach (dec_jobs[n]) begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        if (owner < 0 && dec_jobs[n].read_due[slot] && slot_of_id(
                id, slot
            ) && beat_of(
                dec_jobs[n].read_start[slot]
            ) == beat_of(
                addr
            )) begin
          owner = n;
          dec_jobs[n].read_due[slot] = 1'b0;
          dec_jobs[n].read_serial[slot] = serial[RD][id];
        end
      end
      if (owner >= 0) break;
    end
    if (owner < 0) return;

    for (int n = 0; n < owner; n++) begin
      if (!harq_shared(dec_jobs[n], dec_jobs[owner])) continue;
      case (dec_jobs[n].wb_state)
        WB_RUNNING: fail({early_read(id, addr, requested, dec_jobs[n]), ", write-back running"});
        WB_DONE: begin
          if (requested <= dec_jobs[n].wb_at) begin
            fail($sformatf(
                 "%s, last response in cycle %0d",
                 early_read(
                     id, addr, requested, dec_jobs[n]
                 ),
                 dec_jobs[n].wb_at
                 ));
          end
        end
        WB_WAIT: wb_waits.push_back('{dec_jobs[n].number, ID_W'(id), addr, requested});
        default: ;
      endcase
    end
  endfunction

  // A job whose input or HARQ read failed writes nothing back (section 12),
  // so reads of later jobs no longer wait for it
  function automatic void drop_write_back(input int unsigned id, input logic [31:0] failing);
    foreach (dec_jobs[n]) begin
      if (dec_jobs[n].wb_state != WB_WAIT) continue;
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        if (!slot_of_id(id, slot) || dec_jobs[n].read_due[slot]) continue;
        if (dec_jobs[n].read_serial[slot] == failing) dec_jobs[n].wb_state = WB_NONE;
      end
      if (dec_jobs[n].wb_state != WB_NONE) continue;
      for (int w = wb_waits.size() - 1; w >= 0; w--) begin
        if (wb_waits[w].earlier == dec_jobs[n].number) wb_waits.delete(w);
      end
    end
  endfunction

  // The first write-back transfer on a buffer belongs to the oldest job that
  // has yet to write it back. A write-back starts only after the input read of
  // its job (section 5.4), so a job that has not read its input, such as one
  // that failed its checks and whose record is still to come, is passed over.
  function automatic void take_wb_burst(input longint unsigned addr, input int unsigned beats,
                                        input bit opened);
    if (opened) begin
      foreach (dec_jobs[n]) begin
        if (dec_jobs[n].wb_state != WB_WAIT || dec_jobs[n].read_due[SLOT_INPUT] || beat_of(
                dec_jobs[n].harq_start
            ) != beat_of(
                addr
            )) begin
          continue;
        end
        dec_jobs[n].wb_state  = WB_RUNNING;
        dec_jobs[n].wb_serial = serial[WR][WID_HARQ];
        dec_jobs[n].wb_at     = cycle;
        foreach (wb_waits[w]) begin
          if (wb_waits[w].earlier != dec_jobs[n].number) continue;
          fail($sformatf(
               "%s, write-back started in cycle %0d",
               early_read(
                   wb_waits[w].id, wb_waits[w].addr, wb_waits[w].requested, dec_jobs[n]
               ),
               cycle
               ));
        end
        break;
      end
    end
    foreach (dec_jobs[n]) begin
      if (dec_jobs[n].wb_state == WB_RUNNING && dec_jobs[n].wb_serial == serial[WR][WID_HARQ]) begin
        dec_jobs[n].wb_next = beat_of(addr) + longint'(beats) * STRB_W;
      end
    end
  endfunction

  // A write-back ends with the last response of its bursts once the last one
  // is issued, its transfer has failed or a later transfer has started
  function automatic void update_write_backs();
    bit issued_all;
    foreach (dec_jobs[n]) begin
      if (dec_jobs[n].wb_state != WB_RUNNING) continue;
      issued_all = dec_jobs[n].wb_next >= beat_end(dec_jobs[n].harq_stop) ||
          dec_jobs[n].wb_serial != serial[WR][WID_HARQ] || xfer_failed[WR][WID_HARQ];
      if (issued_all && outstanding_of(WR, WID_HARQ, dec_jobs[n].wb_serial) == 0) begin
        dec_jobs[n].wb_state = WB_DONE;
        dec_jobs[n].wb_at    = cycle;
      end
    end
  endfunction

  // A decode record follows every write response of its job, and records of
  // one ring come in descriptor order. The job of the record leaves the list
  // with every earlier one that has no write-back running, because those had
  // their records or were dropped unread. A job that leaves while it waits
  // for its write-back has none.
  function automatic void take_record(input logic [DATA_W-1:0] data);
    logic [31:0] tag = data[31:0];
    logic        ring = data[32+16];
    int          owner = -1;
    if (ring != 1'b0) return;
    foreach (dec_jobs[n]) begin
      if (dec_jobs[n].tag == tag && dec_jobs[n].wb_state != WB_RUNNING) begin
        owner = n;
        break;
      end
    end
    for (int n = owner; n >= 0; n--) begin
      if (dec_jobs[n].wb_state == WB_RUNNING) continue;
      for (int w = wb_waits.size() - 1; w >= 0; w--) begin
        if (wb_waits[w].earlier == dec_jobs[n].number) wb_waits.delete(w);
      end
      dec_jobs.delete(n);
    end
  endfunction

  // ===========================================================================
  // Write data
  // ===========================================================================
  function automatic strb_t expected_strobes(input wburst_t burst, input int unsigned beat);
    longint unsigned addr = beat_of(burst.addr) + longint'(beat) * STRB_W;
    strb_t           want = '0;
    for (int b = 0; b < STRB_W; b++) begin
      want[b] = (addr + b >= burst.start) && (addr + b < burst.stop);
    end
    return want;
  endfunction

  // One run of strobes, reaching the beat edges that the burst continues past
  function automatic bit strobes_shaped(input strb_t strb, input int unsigned beat,
                                        input int unsigned beats);
    int low = -1;
    int high = -1;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) begin
        if (low < 0) low = b;
        else if (high != b - 1) return 1'b0;
        high = b;
      end
    end
    if (low < 0) return 1'b0;
    if (beat + 1 < beats && high != STRB_W - 1) return 1'b0;
    if (beat > 0 && low != 0) return 1'b0;
    return 1'b1;
  endfunction

  // W beats can come before their address. Every W burst takes the next
  // accepted address in order, and its WLAST must fall on that burst's length.
  function automatic void take_write_beats();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      wburst_t burst = aw_queue[0];
      wbeat_t  beat = w_queue.pop_front();
      strb_t   strb = beat.strb;
      strb_t   want;
      if (beat.last != (w_beat + 1 == burst.beats)) begin
        fail($sformatf(
             "W id %0d beat %0d of burst at %012h: WLAST %0d, the burst has %0d beats",
             burst.id,
             w_beat,
             burst.addr,
             beat.last,
             burst.beats
             ));
      end
      if (burst.id == ID_W'(WID_CPL)) begin
        if (strb != '1) begin
          fail($sformatf("W id %0d beat %0d: record strobes %08h", burst.id, w_beat, strb));
        end
        take_record(beat.data);
      end else if (!burst.known) begin
        if (!strobes_shaped(strb, w_beat, burst.beats)) begin
          fail($sformatf(
               "W id %0d beat %0d of burst at %012h: strobes %08h",
               burst.id,
               w_beat,
               burst.addr,
               strb
               ));
        end
      end else begin
        want = expected_strobes(burst, w_beat);
        if (strb != want) begin
          fail($sformatf(
               "W id %0d beat %0d of burst at %012h: strobes %08h, buffer %012h to %012h needs %08h",
               burst.id,
               w_beat,
               burst.addr,
               strb,
               burst.start,
               burst.stop,
               want
               ));
        end
      end
      w_beat++;
      if (w_beat == burst.beats) begin
        void'(aw_queue.pop_front());
        w_beat = 0;
      end
    end
  endfunction

  // A W burst leads its address from the first cycle its first beat is
  // offered until its AW handshake. The handshake cycle is not counted.
  function automatic void check_w_lead();
    int unsigned leading;
    if (req.awvalid && rsp.awready) aw_taken++;
    leading = w_begun + ((req.wvalid && w_first) ? 1 : 0);
    leading = leading > aw_taken ? leading - aw_taken : 0;
    if (leading > w_lead_peak) w_lead_peak = leading;
    if (leading > W_LEAD) begin
      fail($sformatf("%0d W bursts ahead of their AW, at most %0d", leading, W_LEAD));
    end
    if (req.wvalid && rsp.wready) begin
      if (w_first) w_begun++;
      w_first = req.wlast;
    end
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  initial begin
    for (int d = 0; d < 2; d++) begin
      transfers[d] = 0;
      for (int i = 0; i < IDS; i++) serial[d][i] = 0;
    end
    descriptors     = 0;
    dec_numbers     = 0;
    desc_reads_peak = 0;
    cut_short       = '{0, 0};
    waiting_bursts  = '{0, 0};
    later_bursts    = '{0, 0};
    later_peak      = 0;
    holds_released  = 0;
    for (int i = 0; i < IDS; i++) pairs_seen[i] = 0;
    w_lead_peak = 0;
    trace = $test$plusargs("axi_trace");
    clear_all();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        clear_all();
        continue;
      end

      // Request valid start, for the error reaction check
      if (req.arvalid && !ar_waiting) ar_since = cycle;
      if (req.awvalid && !aw_waiting) aw_since = cycle;
      ar_waiting = req.arvalid && !rsp.arready;
      aw_waiting = req.awvalid && !rsp.awready;

      // Responses first, so an error seen in this cycle rules this request
      if (rsp.rvalid && req.rready) begin
        if (int'(rsp.rid) == RID_DESC && issued[RD][RID_DESC].size() != 0) begin
          take_fetch_beat(rd_beat[rsp.rid], rsp.rresp, rsp.rdata);
        end
        take_response(RD, int'(rsp.rid), rsp.rresp, rsp.rlast);
        rd_beat[rsp.rid] = rsp.rlast ? 0 : rd_beat[rsp.rid] + 1;
        if (int'(rsp.rid) == RID_DESC && rsp.rlast && desc_read_of.size() != 0) begin
          void'(desc_read_of.pop_front());
        end
      end
      if (rsp.bvalid && req.bready) take_response(WR, int'(rsp.bid), rsp.bresp, 1'b1);
      update_write_backs();

      if (req.arvalid && rsp.arready) begin
        longint unsigned start;
        longint unsigned stop;
        bit              matched;
        int unsigned     old_serial;
        old_serial = serial[RD][req.arid];
        take_burst(RD, int'(req.arid), longint'(req.araddr), int'(req.arlen) + 1, ar_since, start,
                   stop, matched);
        if (int'(req.arid) == RID_DESC) take_desc_read(longint'(req.araddr), int'(req.arlen) + 1);
        if (serial[RD][req.arid] != old_serial) begin
          take_job_read(int'(req.arid), longint'(req.araddr), ar_since);
        end
      end

      if (req.awvalid && rsp.awready) begin
        longint unsigned start;
        longint unsigned stop;
        bit              matched;
        wburst_t         burst;
        int unsigned     old_serial;
        old_serial = serial[WR][req.awid];
        take_burst(WR, int'(req.awid), longint'(req.awaddr), int'(req.awlen) + 1, aw_since, start,
                   stop, matched);
        if (int'(req.awid) == WID_HARQ) begin
          take_wb_burst(longint'(req.awaddr), int'(req.awlen) + 1,
                        serial[WR][WID_HARQ] != old_serial);
        end
        burst = '{req.awid, 64'(req.awaddr), 9'(req.awlen) + 9'd1, start, stop, matched};
        aw_queue.push_back(burst);
      end

      if (req.wvalid && rsp.wready) w_queue.push_back('{req.wstrb, req.wlast, req.wdata});
      take_write_beats();
      check_w_lead();
    end
  end

  // ===========================================================================
  // End of run
  // ===========================================================================
  // Names a data transfer that stopped short without an error
  function automatic string open_transfer();
    string channel;
    for (int d = 0; d < 2; d++) begin
      channel = dir_name(d);
      for (int i = 0; i < IDS; i++) begin
        if (open[d][i] && !xfer_failed[d][i] && !may_close[d][i]) begin
          return $sformatf(
              "%s id %0d: transfer of buffer %012h to %012h stopped at %012h",
              channel,
              i,
              xfer_start[d][i],
              xfer_stop[d][i],
              next_addr[d][i]
          );
        end
      end
    end
    return "";
  endfunction

  // Waits a while for unfinished transfers, then reports the first one left
  task automatic finish_check();
    int unsigned waited = 0;
    string       what;
    while (open_transfer() != "" && waited < OPEN_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (open_transfer() != "") fail(open_transfer());

    // A first part left without its second
    for (int id = 0; id < IDS; id++) begin
      if (!paired_id(RD, id) || !pair_prev_valid[id] || pair_error[id] || xfer_failed[RD][id]) begin
        continue;
      end
      close_pair_transfer(id);
      if (only_first_parts(pair_prev[id], id)) begin
        what = pair_name(id);
        fail($sformatf("AR id %0d: %s after %012h missing", id, what, pair_prev[id][0].start));
      end
    end
    note($sformatf(
         "AXI transfers checked: %0d read, %0d write, from %0d descriptors",
         transfers[RD],
         transfers[WR],
         descriptors
         ));
    note($sformatf("W bursts ahead of their address: at most %0d", w_lead_peak));
    note($sformatf(
         "descriptor reads in flight: at most %0d, read pairs in order: %0d HARQ, %0d table",
         desc_reads_peak,
         pairs_seen[RID_HARQ],
         pairs_seen[RID_ENC]
         ));
    note($sformatf(
         "transfers cut short by an error: %0d read, %0d write, %0d held write transfers released",
         cut_short[RD],
         cut_short[WR],
         holds_released
         ));
    note($sformatf(
         "later bursts after error: %0d read, %0d write, at most %0d per transfer, %0d read and %0d write bursts already requested",
         later_bursts[RD],
         later_bursts[WR],
         later_peak,
         waiting_bursts[RD],
         waiting_bursts[WR]
         ));
  endtask

endmodule
