// =============================================================================
// tb_jq.sv : register file and job queue testbench
// =============================================================================

module tb_jq
  import ptd_pkg::*;
  import jq_ref_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
);

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int RANDOM_JOBS = 400;
  localparam int PIPE_DEPTH = 4;

  localparam addr_t DEC_BASE = 48'h0000_1000_0000;
  localparam addr_t ENC_BASE = 48'h0000_2000_0000;
  localparam addr_t CPL_BASE = 48'h0000_3000_0040;
  localparam addr_t MOVED_BASE = 48'h0000_4000_0000;
  localparam int PAGE_BYTES = 4096;

  localparam build_t OPT = '{
      encoder: ENCODER_EN,
      harq: HARQ_EN,
      table_mode: TABLE_EN,
      soft_export: SOFT_OUT_EN
  };

  // Set at declaration so that no process sees a clock edge or a released
  // reset at time zero
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle;

  initial forever #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [AXIL_STRB_W-1:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   irq;

  ptd_csr_if csr_regs ();
  ptd_dma_rd_if desc_rd ();
  ptd_dma_wr_if cpl_wr ();
  ptd_job_if stage_job[2] ();
  ptd_job_if stage_done[2] ();

  ptd_csr #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .regs          (csr_regs.csr)
  );

  ptd_job_queue #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_job_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .regs    (csr_regs.jq),
      .desc_rd (desc_rd.client),
      .cpl_wr  (cpl_wr.client),
      .dec_job (stage_job[0].src),
      .dec_done(stage_done[0].dst),
      .enc_job (stage_job[1].src),
      .enc_done(stage_done[1].dst),
      .irq     (irq)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Software-visible state of the testbench
  // ===========================================================================
  typedef struct {
    int          index;
    int unsigned tag;
    verdict_t    verdict;
    fields_t     fields;
  } submitted_t;

  typedef struct {
    int         status;
    int         detail;
    int         harq_state;
    job_stats_t stats;
  } outcome_t;

  desc_t      slot              [2]   [int];
  int         slot_fail         [2]   [int];
  submitted_t submitted         [2]   [$];
  outcome_t   outcome           [2]   [$];
  int         dispatched        [2];
  int         tb_prod           [2];
  int         tb_fetch          [2];
  int         ring_size         [2];
  addr_t      ring_base         [2];
  addr_t      cpl_base;
  int         cpl_size;
  int         cpl_prod;
  int         cpl_phase;
  int         cpl_cons_newest;
  beat_t      cpl_mem           [int];
  int         records;
  int         records_by_ring   [2];
  int         last_ok_cycle;
  int         last_err_cycle;
  int         last_fetch_ring;
  bit         check_alternation;
  int         alternation_grace;
  int         fetch_wait_extra;
  bit         inject_dma_errors;
  bit         force_dma_error   [2];
  bit         fast_downstream;
  bit         hold_encoder;
  bit         hold_decoder;
  int         wr_wait_extra;
  int         rd_log_first      [2]   [$];
  int         rd_log_count      [2]   [$];
  int         cpl_fail_plan     [$];
  bit         fail_next_multi;
  int         page_starts;
  int         done_gap;
  int         last_done         [2];
  int         partial_beside;
  int         full_beside;
  int         cpl_writes;

  function automatic void clear_model();
    for (int ring = 0; ring < 2; ring++) begin
      submitted[ring].delete();
      outcome[ring].delete();
      dispatched[ring] = 0;
      tb_prod[ring]    = 0;
      tb_fetch[ring]   = 0;
      ring_size[ring]  = 2;
      ring_base[ring]  = '0;
    end
    cpl_size        = 2;
    cpl_prod        = 0;
    cpl_phase       = 1;
    cpl_cons_newest = 0;
    cpl_mem.delete();
    last_fetch_ring   = -1;
    check_alternation = 0;
    alternation_grace = 0;
    fetch_wait_extra  = 0;
    inject_dma_errors = 1;
    force_dma_error   = '{0, 0};
    fast_downstream   = 0;
    hold_encoder      = 0;
    hold_decoder      = 0;
    wr_wait_extra     = 0;
    cpl_fail_plan.delete();
    fail_next_multi = 0;
    done_gap        = 0;
    last_done       = '{0, 0};
    for (int ring = 0; ring < 2; ring++) begin
      rd_log_first[ring].delete();
      rd_log_count[ring].delete();
    end
  endfunction

  // ===========================================================================
  // Descriptor read model
  // ===========================================================================
  // Reads are accepted while up to RD_OUTSTANDING are open and return in
  // request order after a random latency. A slot set to fail returns its
  // response on one beat, which ends the read. The model follows the rules
  // of the specification: the failing descriptor is consumed, and the read
  // restarts after it, discarding the younger reads of the ring.
  localparam int RD_OUTSTANDING = 6;

  typedef struct {
    int ring;
    int first;
    int count;
    int ready_cycle;
    bit dropped;
  } rd_read_t;

  rd_read_t rd_queue      [$];
  int       rd_beat;
  int       rd_max_open;
  int       slot_fail_beat[2] [int];
  int       rewind_to     [2];
  bit       rewind_skip   [2];

  function automatic int ring_of_addr(addr_t addr);
    for (int ring = 0; ring < 2; ring++) begin
      if (addr >= ring_base[ring] && addr < ring_base[ring] + (DESC_BYTES << ring_size[ring])) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic void accept_read(addr_t addr, dma_len_t len);
    rd_read_t entry;
    int       most;
    entry.ring = ring_of_addr(addr);
    if (entry.ring < 0) begin
      fail($sformatf("descriptor read outside both rings at %h", addr));
      entry.ring = 0;
    end
    entry.first   = int'((addr - ring_base[entry.ring]) / DESC_BYTES);
    entry.count   = int'(len) / DESC_BYTES;
    entry.dropped = 0;
    if (int'(len) % DESC_BYTES != 0 || entry.count == 0) fail($sformatf("read length %0d", len));

    // a read decided before a rewind still starts at the old place
    if (rewind_skip[entry.ring]) begin
      rewind_skip[entry.ring] = 0;
      entry.dropped = 1;
    end
    if (entry.first != tb_fetch[entry.ring]) begin
      fail($sformatf(
           "ring %0d read from index %0d, expected %0d",
           entry.ring,
           entry.first,
           tb_fetch[entry.ring]
           ));
    end
    most = max_transfer(entry.first, tb_prod[entry.ring], ring_size[entry.ring]);
    if (entry.count > most) begin
      fail($sformatf(
           "ring %0d read of %0d from %0d, at most %0d allowed",
           entry.ring,
           entry.count,
           entry.first,
           most
           ));
    end
    if (check_alternation && alternation_grace > 0) begin
      alternation_grace--;
    end else if (check_alternation && entry.ring == last_fetch_ring &&
                 tb_fetch[1-entry.ring] != tb_prod[1-entry.ring]) begin
      fail("fetch did not alternate while both rings had work");
    end
    last_fetch_ring = entry.ring;
    tb_fetch[entry.ring] = (entry.first + entry.count) % (1 << ring_size[entry.ring]);
    if (entry.dropped) tb_fetch[entry.ring] = rewind_to[entry.ring];
    rd_log_first[entry.ring].push_back(entry.first);
    rd_log_count[entry.ring].push_back(entry.count);
    entry.ready_cycle = cycle + $urandom_range(2, 40) + fetch_wait_extra;
    rd_queue.push_back(entry);
    if (rd_queue.size() > rd_max_open) rd_max_open = rd_queue.size();
  endfunction

  // The failing beat of a descriptor, or -1
  function automatic int fail_beat_of(int ring, int index);
    if (!slot_fail[ring].exists(index) || slot_fail[ring][index] == 0) return -1;
    return slot_fail_beat[ring].exists(index) ? slot_fail_beat[ring][index] : 0;
  endfunction

  // The failing descriptor is consumed; the rest of its read and the younger
  // reads of the ring are read again
  function automatic void rewind(int ring, int index);
    rewind_to[ring] = (index + 1) % (1 << ring_size[ring]);
    for (int i = 1; i < rd_queue.size(); i++) begin
      if (rd_queue[i].ring == ring) rd_queue[i].dropped = 1;
    end
    if (desc_rd.req_valid && !desc_rd.req_ready && ring_of_addr(desc_rd.req_addr) == ring) begin
      rewind_skip[ring] = 1;
    end else begin
      tb_fetch[ring] = rewind_to[ring];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_queue.delete();
      rd_beat = 0;
      rewind_skip = '{0, 0};
      desc_rd.req_ready  <= 1'b0;
      desc_rd.data_valid <= 1'b0;
    end else begin
      if (desc_rd.req_valid && desc_rd.req_ready) accept_read(desc_rd.req_addr, desc_rd.req_len);

      if (desc_rd.data_valid && desc_rd.data_ready) begin
        automatic rd_read_t head = rd_queue[0];
        automatic
        int
        index = (head.first + failing_descriptor(
            rd_beat
        )) % (1 << ring_size[head.ring]);
        if (desc_rd.data_err && !head.dropped) rewind(head.ring, index);
        if (desc_rd.data_last) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end

      desc_rd.req_ready <= rd_queue.size() < RD_OUTSTANDING && $urandom_range(0, 3) != 0;

      if (!(desc_rd.data_valid && !desc_rd.data_ready)) begin
        desc_rd.data_valid <= 1'b0;
        if (rd_queue.size() != 0 && rd_queue[0].ready_cycle <= cycle && $urandom_range(
                0, 3
            ) != 0) begin
          automatic rd_read_t head = rd_queue[0];
          automatic int desc = failing_descriptor(rd_beat);
          automatic int index = (head.first + desc) % (1 << ring_size[head.ring]);
          automatic int resp = slot_fail[head.ring].exists(index) ? slot_fail[head.ring][index] : 0;
          automatic bit bad = fail_beat_of(head.ring, index) == rd_beat % DESC_BEATS;
          desc_rd.data_valid <= 1'b1;
          desc_rd.data_resp  <= bad ? 2'(resp) : RESP_OKAY;
          desc_rd.data_err   <= bad;
          desc_rd.data_last  <= bad || rd_beat == DESC_BEATS * head.count - 1;
          desc_rd.data_bytes <= bad ? '0 : (BEAT_OFS_W + 1)'(BEAT_BYTES);
          for (int b = 0; b < BEAT_BYTES; b++) begin
            desc_rd.data[b*8+:8] <= bad ? 8'($urandom) :
                slot[head.ring][index][(rd_beat%DESC_BEATS)*BEAT_BYTES+b];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Downstream pipelines
  // ===========================================================================
  typedef struct {
    job_t job;
    int   release_cycle;
  } held_t;

  held_t pipe[2][$];

  // A token entering a stage is checked against what software submitted
  function automatic void check_dispatch(int ring, job_t job);
    submitted_t want;
    if (dispatched[ring] >= submitted[ring].size()) begin
      fail($sformatf("ring %0d dispatched a job nobody submitted", ring));
      return;
    end
    want = submitted[ring][dispatched[ring]];
    dispatched[ring]++;
    if (want.verdict.status == ST_FETCH_ERR) want.tag = 0;
    if (int'(job.ring) != ring || int'(job.ring_index) != want.index || job.tag != want.tag ||
        int'(job.status) != want.verdict.status || int'(job.err_field) != want.verdict.field) begin
      fail($sformatf(
           "ring %0d token index %0d tag %h status %0d/%0d, expected %0d %h %0d/%0d",
           ring,
           job.ring_index,
           job.tag,
           job.status,
           job.err_field,
           want.index,
           want.tag,
           want.verdict.status,
           want.verdict.field
           ));
    end
    if (want.verdict.status == ST_OK && (int'(job.k) != want.fields.k ||
        job.in_addr != ADDR_W'(want.fields.in_addr) || job.stats != '0)) begin
      fail($sformatf("ring %0d token fields differ at index %0d", ring, want.index));
    end
  endfunction

  // Stages return jobs in order, sometimes with a data-path error
  function automatic job_t finish(int ring, job_t job);
    outcome_t result;
    if (job.status == ST_OK) begin
      job.stats      = job_stats_t'($urandom);
      job.harq_state = harq_state_e'($urandom_range(0, 2));
      if (force_dma_error[ring] || (inject_dma_errors && $urandom_range(0, 7) == 0)) begin
        force_dma_error[ring] = 0;
        job.status    = ST_DMA_ERR;
        job.err_field = {2'b00, 2'($urandom_range(2, 3)), 4'($urandom_range(1, 11))};
      end
    end
    result.status     = int'(job.status);
    result.detail     = int'(job.err_field);
    result.harq_state = (ring == 0) ? int'(job.harq_state) : 0;
    result.stats      = (ring == 0 && job.status == ST_OK) ? job.stats : '0;
    outcome[ring].push_back(result);
    return job;
  endfunction

  // Longest stage latency, decoder and encoder
  localparam int RELEASE_MAX[2] = '{120, 80};

  function automatic bit stage_held(int ring);
    return (ring == 0) ? hold_decoder : hold_encoder;
  endfunction

  // A stage with room takes a job in three cycles of four
  function automatic bit stage_room(int ring);
    return pipe[ring].size() < PIPE_DEPTH && $urandom_range(0, 3) != 0;
  endfunction

  // The oldest job leaves after its latency, in every second cycle on average,
  // and at least done_gap cycles after the job before it
  function automatic bit stage_release(int ring);
    return pipe[ring].size() != 0 && pipe[ring][0].release_cycle <= cycle &&
        cycle >= last_done[ring] + done_gap && $urandom_range(0, 1);
  endfunction

  for (genvar ring = 0; ring < 2; ring++) begin : g_stage
    if (ring == 0 || ENCODER_EN) begin : g_model
      always @(posedge clk) begin
        if (!rst_n) begin
          pipe[ring].delete();
          stage_job[ring].ready  <= 1'b0;
          stage_done[ring].valid <= 1'b0;
        end else begin
          if (stage_job[ring].valid && stage_job[ring].ready) begin
            held_t entry;
            check_dispatch(ring, stage_job[ring].job);
            entry.job           = stage_job[ring].job;
            entry.release_cycle = cycle + $urandom_range(0, RELEASE_MAX[ring]);
            pipe[ring].push_back(entry);
          end
          if (stage_done[ring].valid && stage_done[ring].ready) void'(pipe[ring].pop_front());

          stage_job[ring].ready <= !stage_held(ring) && (fast_downstream || stage_room(ring));
          if (!(stage_done[ring].valid && !stage_done[ring].ready)) begin
            if (stage_release(ring)) begin
              stage_done[ring].valid <= 1'b1;
              stage_done[ring].job   <= finish(ring, pipe[ring][0].job);
              pipe[ring][0].release_cycle = 1 << 30;
              last_done[ring] = cycle;
            end else begin
              stage_done[ring].valid <= 1'b0;
            end
          end
        end
      end
    end else begin : g_absent
      // as in ptd_top without the encoder
      assign stage_job[ring].ready  = 1'b0;
      assign stage_done[ring].valid = 1'b0;
      assign stage_done[ring].job   = '0;

      always @(posedge clk) begin
        if (stage_job[ring].valid) fail("encode job dispatched without an encoder");
      end
    end
  end

  // ===========================================================================
  // Completion record model
  // ===========================================================================
  // Record writes are accepted while up to WR_OUTSTANDING are open. Beats
  // are matched to requests in order, and each write responds after its
  // last beat and a random latency, in request order. Records are checked
  // when their write is acknowledged in ring order. After a failed write the
  // model ignores later responses until the write is retried from CPL_PROD.
  localparam int WR_OUTSTANDING = 8;

  typedef struct {
    int first;
    int count;
    int beat_start;
    int wait_cycles;
  } wr_write_t;

  wr_write_t wr_queue     [$];
  beat_t     wr_beats     [$];
  bit        wr_lasts     [$];
  int        wr_assigned;
  int        wr_base_beat;
  int        wr_max_open;
  bit        wr_hold;
  int        wr_err_slot;
  int        wr_late;
  int        wr_err_count;
  bit        land_partial;

  // Record write watch. Records are counted in take order from their take to
  // their write request. A record must be requested at once while no record
  // write is open, and beside an open write once no job is ahead.
  localparam int START_CYCLES = 4;
  localparam int TAIL_CYCLES = 8;
  localparam int CPL_TRANSFERS = 4;

  typedef struct {
    int cycle;
    int first;
    int count;
    int open;
  } wr_log_t;

  int      take_seq;
  int      request_seq;
  int      ack_seq;
  int      take_cycle  [$];
  wr_log_t wr_log      [$];
  int      start_wait;
  int      tail_wait;

  function automatic beat_t expected_record(int ring);
    beat_t      record = '0;
    submitted_t want;
    outcome_t   result;
    if (submitted[ring].size() == 0) begin
      fail($sformatf("record for ring %0d with nothing submitted", ring));
      return record;
    end
    want = submitted[ring].pop_front();
    dispatched[ring]--;
    if (ring == 0 || ENCODER_EN) begin
      if (want.verdict.status != ST_OK) begin
        result.status     = want.verdict.status;
        result.detail     = want.verdict.field;
        result.harq_state = 0;
        result.stats      = '0;
        void'(outcome[ring].pop_front());
      end else begin
        result = outcome[ring].pop_front();
      end
    end else begin
      result.status     = want.verdict.status;
      result.detail     = want.verdict.field;
      result.harq_state = 0;
      result.stats      = '0;
    end
    record[31:0]    = (want.verdict.status == ST_FETCH_ERR) ? 32'h0 : want.tag;
    record[39:32]   = 8'(result.status);
    record[47:40]   = 8'(result.detail);
    record[48]      = 1'(ring);
    record[53:52]   = 2'(result.harq_state);
    record[79:64]   = 16'(want.index);
    record[101:96]  = result.stats.half_used;
    record[104]     = result.stats.crc_checked;
    record[105]     = result.stats.crc_pass;
    record[109:108] = result.stats.stop_reason;
    record[124:112] = result.stats.flips;
    record[255]     = 1'(cpl_phase);
    return record;
  endfunction

  function automatic void accept_write(addr_t addr, dma_len_t len);
    wr_write_t entry;
    entry.first       = int'((addr - cpl_base) / CPL_BYTES);
    entry.count       = int'(len) / CPL_BYTES;
    entry.beat_start  = wr_assigned;
    entry.wait_cycles = $urandom_range(1, 30) + wr_wait_extra;
    wr_assigned += entry.count;
    if (int'(len) % CPL_BYTES != 0 || entry.count == 0 || entry.count > 8) begin
      fail($sformatf("record write length %0d", len));
    end
    if (entry.first + entry.count > (1 << cpl_size)) fail("record write past the ring end");
    if (int'(addr % PAGE_BYTES) + int'(len) > PAGE_BYTES) begin
      fail($sformatf("record write at %h of %0d bytes crosses a 4 KiB boundary", addr, len));
    end
    if (addr % PAGE_BYTES == 0 && entry.first != 0) page_starts++;
    // A write of fewer than eight records, cut at the ring end or a page end
    // or not, goes beside an open write only once no job is left in a stage
    if (entry.count < 8 && wr_queue.size() != 0) begin
      if (pipe[0].size() + pipe[1].size() != 0) begin
        fail($sformatf("write of %0d records beside an open write, jobs in a stage", entry.count));
      end
      partial_beside++;
    end
    if (entry.count == 8 && wr_queue.size() != 0) full_beside++;
    // the retry writes again from the first record not acknowledged
    if (wr_hold && wr_queue.size() == 0) request_seq = ack_seq;
    request_seq += entry.count;

    // A write can start in the cycle of the failing response. It belongs to
    // the failed round, and only the first write after the round is a retry.
    if (wr_hold && wr_queue.size() != 0) begin
      wr_late++;
      if (wr_late > 1) fail("record write started while a failed write was held");
    end else if (wr_hold) begin
      wr_late = 0;
      if (entry.first != cpl_prod) begin
        fail($sformatf("retry writes slot %0d, expected %0d", entry.first, cpl_prod));
      end
      wr_hold = 0;
    end
    for (int i = 0; i < entry.count; i++) begin
      if (!slot_allowed(entry.first + i, cpl_cons_newest, cpl_size)) begin
        fail("record written into a full completion ring");
      end
    end
    wr_log.push_back('{cycle: cycle, first: entry.first, count: entry.count,
                     open: wr_queue.size()});
    wr_queue.push_back(entry);
    cpl_writes++;
    if (wr_queue.size() > wr_max_open) wr_max_open = wr_queue.size();
  endfunction

  // Records of an acknowledged write, in ring order
  function automatic void acknowledge(wr_write_t entry);
    if (entry.first != cpl_prod) begin
      fail($sformatf("write of slot %0d acknowledged, expected slot %0d", entry.first, cpl_prod));
    end
    for (int i = 0; i < entry.count; i++) begin
      automatic beat_t data = wr_beats[entry.beat_start+i-wr_base_beat];
      automatic beat_t want = expected_record(int'(data[48]));
      if (data != want) begin
        fail($sformatf("record %0d is %h, expected %h", cpl_prod, data, want));
      end
      cpl_mem[cpl_prod] = data;
      records++;
      ack_seq++;
      records_by_ring[data[48]]++;
      cpl_prod = (cpl_prod + 1) % (1 << cpl_size);
      if (cpl_prod == 0) cpl_phase = 1 - cpl_phase;
    end
    last_ok_cycle = cycle;
  endfunction

  // Once per cycle, after the handshakes of the write port. A job counts as
  // ahead while a descriptor read is open or a job submitted is not taken.
  function automatic void watch_writes();
    int waiting;
    bit sent;
    bit ahead;
    if (|u_job_queue.done_ready) begin
      take_seq++;
      take_cycle.push_back(cycle);
    end
    waiting = take_seq - request_seq;
    sent = wr_base_beat + wr_beats.size() == wr_assigned;
    ahead = rd_queue.size() != 0 || submitted[0].size() + submitted[1].size() != take_seq - ack_seq;

    if (!wr_hold && waiting > 0 && wr_queue.size() == 0 && !cpl_wr.req_valid) start_wait++;
    else start_wait = 0;
    if (start_wait == START_CYCLES + 1) begin
      fail($sformatf("%0d records wait with no record write open", waiting));
    end

    if (!wr_hold && !ahead && waiting > 0 && wr_queue.size() < CPL_TRANSFERS && sent &&
        !cpl_wr.req_valid) begin
      tail_wait++;
    end else begin
      tail_wait = 0;
    end
    if (tail_wait == TAIL_CYCLES + 1) begin
      fail($sformatf(
           "last %0d records wait beside %0d open record writes with no job ahead",
           waiting,
           wr_queue.size()
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_queue.delete();
      wr_beats.delete();
      wr_lasts.delete();
      wr_assigned  = 0;
      wr_base_beat = 0;
      wr_hold      = 0;
      take_seq     = 0;
      request_seq  = 0;
      ack_seq      = 0;
      start_wait   = 0;
      tail_wait    = 0;
      take_cycle.delete();
      wr_log.delete();
      cpl_wr.req_ready  <= 1'b0;
      cpl_wr.data_ready <= 1'b0;
      cpl_wr.rsp_valid  <= 1'b0;
    end else begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) accept_write(cpl_wr.req_addr, cpl_wr.req_len);
      if (cpl_wr.data_valid && cpl_wr.data_ready) begin
        wr_beats.push_back(cpl_wr.data);
        wr_lasts.push_back(cpl_wr.data_last);
      end

      if (cpl_wr.rsp_valid && cpl_wr.rsp_ready) begin
        automatic wr_write_t entry = wr_queue.pop_front();
        for (int i = 0; i < entry.count; i++) begin
          if (wr_lasts[entry.beat_start+i-wr_base_beat] != (i == entry.count - 1)) begin
            fail("record write with a misplaced last beat");
          end
        end
        if (!cpl_wr.rsp_err && !wr_hold) begin
          acknowledge(entry);
        end else if (cpl_wr.rsp_err) begin
          last_err_cycle = cycle;
          if (!wr_hold) begin
            wr_hold      = 1;
            wr_late      = 0;
            wr_err_slot  = entry.first;
            wr_err_count = entry.count;
            if (land_partial) begin
              for (int i = 0; i < entry.count / 2; i++) begin
                cpl_mem[entry.first+i] = wr_beats[entry.beat_start+i-wr_base_beat];
              end
            end
          end
        end
        for (int i = 0; i < entry.count; i++) begin
          void'(wr_beats.pop_front());
          void'(wr_lasts.pop_front());
        end
        wr_base_beat += entry.count;
      end
      watch_writes();

      cpl_wr.req_ready  <= wr_queue.size() < WR_OUTSTANDING && $urandom_range(0, 2) != 0;
      cpl_wr.data_ready <= $urandom_range(0, 2) != 0;
      if (!(cpl_wr.rsp_valid && !cpl_wr.rsp_ready)) begin
        cpl_wr.rsp_valid <= 1'b0;
        if (wr_queue.size() != 0 &&
            wr_beats.size() >= wr_queue[0].beat_start + wr_queue[0].count - wr_base_beat) begin
          if (wr_queue[0].wait_cycles > 0) begin
            wr_queue[0].wait_cycles--;
          end else begin
            automatic int resp = cpl_fail_plan.size() != 0 ? cpl_fail_plan.pop_front() : 0;
            if (fail_next_multi && wr_queue[0].count >= 2) begin
              resp            = 2;
              fail_next_multi = 0;
            end
            cpl_wr.rsp_valid <= 1'b1;
            cpl_wr.rsp_err   <= resp != 0;
            cpl_wr.rsp_resp  <= 2'(resp);
            wr_queue[0].wait_cycles = 1 << 30;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Interrupt monitor
  // ===========================================================================
  logic irq_seen;
  int   irq_rise_cycle;

  always @(posedge clk) begin
    irq_seen <= irq;
    if (irq && !irq_seen) irq_rise_cycle = cycle;
  end

  // ===========================================================================
  // AXI4-Lite manager
  // ===========================================================================
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] want = RESP_OKAY);
    bit aw_done = 0;
    bit w_done = 0;
    int aw_delay = $urandom_range(0, 2);
    int w_delay = $urandom_range(0, 2);
    awaddr <= addr;
    wdata  <= data;
    wstrb  <= strb;
    while (!(aw_done && w_done)) begin
      awvalid <= !aw_done && aw_delay == 0;
      wvalid  <= !w_done && w_delay == 0;
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do begin
      bready <= $urandom_range(0, 2) != 0;
      @(posedge clk);
    end while (!(bvalid && bready));
    bready <= 1'b0;
    if (bresp != want)
      fail($sformatf("write %h gave response %0d, expected %0d", addr, bresp, want));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic [1:0] want = RESP_OKAY);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do begin
      rready <= $urandom_range(0, 2) != 0;
      @(posedge clk);
    end while (!(rvalid && rready));
    rready <= 1'b0;
    data = rdata;
    if (rresp != want)
      fail($sformatf("read %h gave response %0d, expected %0d", addr, rresp, want));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== want)
      fail($sformatf("%s: register %h reads %h, expected %h", what, addr, value, want));
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [31:0] want, input string what,
                              input logic [3:0] strb = 4'hF);
    reg_write(addr, data, strb);
    expect_reg(addr, want, what);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Software helpers
  // ===========================================================================
  localparam logic [11:0] RING_REG[2] = '{12'h020, 12'h040};

  function automatic logic [11:0] ring_reg(int ring, int offset);
    return RING_REG[ring] + 12'(offset);
  endfunction

  task automatic setup_ring(input int ring, input addr_t base, input int log2_size);
    reg_write(ring_reg(ring, 'h0C), 0);
    reg_write(ring_reg(ring, 'h00), base[31:0]);
    reg_write(ring_reg(ring, 'h04), 32'(base[47:32]));
    reg_write(ring_reg(ring, 'h08), log2_size);
    ring_base[ring] = base;
    ring_size[ring] = log2_size;
    tb_prod[ring]   = 0;
    tb_fetch[ring]  = 0;
  endtask

  task automatic setup_cpl(input int log2_size);
    reg_write(12'h060, cpl_base[31:0]);
    reg_write(12'h064, 32'(cpl_base[47:32]));
    reg_write(12'h068, log2_size);
    cpl_size        = log2_size;
    cpl_prod        = 0;
    cpl_phase       = 1;
    cpl_cons_newest = 0;
    cpl_mem.delete();
  endtask

  task automatic enable(input int ring, input bit on);
    reg_write(ring_reg(ring, 'h0C), 32'(on));
  endtask

  task automatic enable_both();
    enable(0, 1);
    enable(1, 1);
  endtask

  // Place one descriptor and ring the doorbell, waiting for ring space
  task automatic submit(input int ring, input fields_t f, input int fetch_resp = 0,
                        input bit doorbell = 1, input int fail_beat = -1);
    desc_t             d;
    submitted_t        entry;
    logic       [31:0] cons;
    int                size = 1 << ring_size[ring];
    reg_read(ring_reg(ring, 'h14), cons);
    while ((tb_prod[ring] + 1) % size == int'(cons)) begin
      service();
      reg_read(ring_reg(ring, 'h14), cons);
    end
    f.tag = $urandom;
    pack(f, d);
    entry.index   = tb_prod[ring];
    entry.tag     = f.tag;
    entry.fields  = f;
    entry.verdict = ref_check(d, ring, OPT);
    if (fetch_resp != 0) begin
      entry.verdict.status = ST_FETCH_ERR;
      entry.verdict.field  = fetch_resp * 16;
    end
    slot[ring][entry.index]           = d;
    slot_fail[ring][entry.index]      = fetch_resp;
    slot_fail_beat[ring][entry.index] = (fail_beat < 0) ? $urandom_range(0, 3) : fail_beat;
    submitted[ring].push_back(entry);
    tb_prod[ring] = (tb_prod[ring] + 1) % size;
    if (doorbell) reg_write(ring_reg(ring, 'h10), tb_prod[ring]);
  endtask

  // Consume every record that memory shows as new, by its phase bit
  int sw_cons;
  int sw_phase;

  // Software scans by phase, but never past CPL_PROD
  task automatic service();
    int          seen = 0;
    logic [31:0] prod;
    reg_read(12'h070, prod);
    while (sw_cons != int'(prod[15:0]) && cpl_mem.exists(
        sw_cons
    ) && int'(cpl_mem[sw_cons][255]) == sw_phase) begin
      sw_cons = (sw_cons + 1) % (1 << cpl_size);
      if (sw_cons == 0) sw_phase = 1 - sw_phase;
      seen++;
    end
    if (seen != 0) begin
      cpl_cons_newest = sw_cons;
      reg_write(12'h074, sw_cons);
    end
  endtask

  task automatic drain(input string what);
    logic [31:0] status;
    int          waited = 0;
    do begin
      service();
      wait_cycles(20);
      reg_read(12'h00C, status);
      waited++;
    end while ((status[0] || submitted[0].size() + submitted[1].size() != 0) && waited < 2000);
    service();
    if (waited >= 2000) fail($sformatf("%s: queue did not drain", what));
    for (int ring = 0; ring < 2; ring++) begin
      expect_reg(ring_reg(ring, 'h14), tb_prod[ring], $sformatf("%s ring %0d CONS", what, ring));
    end
    expect_reg(12'h070, cpl_prod, $sformatf("%s CPL_PROD", what));
  endtask

  function automatic fields_t legal_job(int ring);
    fields_t f = (ring == 0) ? base_decode() : base_encode();
    set_k(f, 8 * $urandom_range(5, 768));
    if (TABLE_EN && $urandom_range(0, 3) == 0) f.ilv = 1;
    if (HARQ_EN && ring == 0) f.harq = $urandom_range(0, 2);
    return f;
  endfunction

  function automatic fields_t bad_job(int ring);
    fields_t f = legal_job(ring);
    f.memory = 1;
    return f;
  endfunction

  function automatic fields_t broken_job(int ring);
    fields_t f = legal_job(ring);
    unique case ($urandom_range(
        0, 5
    ))
      0: f.k = f.k + 4;
      1: f.memory = 1;
      2: f.f1 = 2;
      3: f.e = 1;
      4: f.half_limit = 0;
      default: f.out_addr[60] = 1'b1;
    endcase
    return f;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    logic [31:0] capability;
    capability = {8'd0, 8'd48, 4'd0, 4'd8, 4'd0, SOFT_OUT_EN, TABLE_EN, HARQ_EN, ENCODER_EN};
    expect_reg(12'h000, 32'h5054_4443, "ID");
    expect_reg(12'h004, 32'h0001_0000, "VERSION");
    expect_reg(12'h008, capability, "CAPABILITY");
    expect_reg(12'h00C, 0, "STATUS");
    for (int ring = 0; ring < 2; ring++) begin
      expect_reg(ring_reg(ring, 'h00), 0, "BASE_LO");
      expect_reg(ring_reg(ring, 'h04), 0, "BASE_HI");
      expect_reg(ring_reg(ring, 'h08), 1, "SIZE");
      expect_reg(ring_reg(ring, 'h0C), 0, "CTRL");
      expect_reg(ring_reg(ring, 'h10), 0, "PROD");
      expect_reg(ring_reg(ring, 'h14), 0, "CONS");
    end
    expect_reg(12'h060, 0, "CPL_BASE_LO");
    expect_reg(12'h064, 0, "CPL_BASE_HI");
    expect_reg(12'h068, 1, "CPL_SIZE");
    expect_reg(12'h070, 0, "CPL_PROD");
    expect_reg(12'h074, 0, "CPL_CONS");
    expect_reg(12'h080, 0, "IRQ_STATUS");
    expect_reg(12'h084, 0, "IRQ_MASK");
    expect_reg(12'h088, 1, "COAL_COUNT");
    expect_reg(12'h08C, 0, "COAL_TIMEOUT");
    expect_reg(12'h090, 0, "CPL_ERR");
    expect_reg(12'h094, 0, "CPL_ERR_INDEX");
  endtask

  task automatic test_register_access();
    logic [31:0] value;
    logic [11:0] unmapped[] = '{
        12'h010,
        12'h01C,
        12'h038,
        12'h058,
        12'h06C,
        12'h078,
        12'h098,
        12'h100,
        12'hFFC
    };
    logic [11:0] read_only[] = '{
        12'h000,
        12'h004,
        12'h008,
        12'h00C,
        12'h034,
        12'h054,
        12'h070,
        12'h094
    };

    // unmapped offsets
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], value, RESP_SLVERR);
      if (value != 0) fail($sformatf("unmapped read %h returned %h", unmapped[i], value));
      reg_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
    end

    // read-only registers keep their value
    foreach (read_only[i]) begin
      logic [31:0] previous;
      reg_read(read_only[i], previous);
      write_expect(read_only[i], ~previous, previous, "read-only write");
    end

    // field masks
    write_expect(12'h020, 32'hFFFF_FFFF, 32'hFFFF_FF80, "DEC_BASE_LO mask");
    write_expect(12'h024, 32'hFFFF_FFFF, 32'h0000_FFFF, "DEC_BASE_HI mask");
    write_expect(12'h060, 32'hFFFF_FFFF, 32'hFFFF_FFE0, "CPL_BASE_LO mask");
    write_expect(12'h048, 32'h0000_000F, 15, "ENC_SIZE 15");
    write_expect(12'h048, 0, 15, "ENC_SIZE 0 ignored");
    write_expect(12'h048, 32'h0000_0030, 15, "ENC_SIZE field 0 ignored");
    write_expect(12'h084, 32'hFFFF_FFFF, 32'hF, "IRQ_MASK mask");
    write_expect(12'h088, 32'hFFFF_FFFF, 32'hFFFF, "COAL_COUNT mask");
    write_expect(12'h08C, 32'hFFFF_FFFF, 32'hFF_FFFF, "COAL_TIMEOUT mask");
    reg_write(12'h084, 0);
    reg_write(12'h088, 1);
    reg_write(12'h08C, 0);

    // byte strobes
    reg_write(12'h040, 32'h0000_0000);
    write_expect(12'h040, 32'hAABB_CCDD, 32'h0000_CC00, "strobe byte 1", 4'b0010);
    write_expect(12'h040, 32'h1122_3344, 32'h1100_CC00, "strobe byte 3", 4'b1000);
    write_expect(12'h040, 32'hFFFF_FFFF, 32'h1100_CC00, "no strobes", 4'b0000);

    // producer index limits and BAD_DB
    reg_write(12'h048, 3);
    write_expect(12'h050, 7, 7, "PROD at size - 1");
    write_expect(12'h050, 8, 7, "PROD at size ignored");
    expect_reg(12'h04C, 32'h100, "BAD_DB set");
    write_expect(12'h04C, 32'h0, 32'h100, "BAD_DB kept by a zero write");
    write_expect(12'h04C, 32'h100, 32'h0, "BAD_DB cleared");
    write_expect(12'h050, 32'h0001_0003, 3, "PROD upper bits ignored");
    write_expect(12'h050, 32'h0000_0102, 2, "PROD byte strobe", 4'b0001);

    // an accepted base or size write zeroes the indexes
    reg_write(12'h040, 32'h0000_1000);
    expect_reg(12'h050, 0, "PROD zeroed by base write");

    // configuration is locked while enabled, PROD is not
    reg_write(12'h04C, 1);
    write_expect(12'h040, 32'h0000_2000, 32'h0000_1000, "BASE locked while enabled");
    write_expect(12'h048, 5, 3, "SIZE locked while enabled");
    write_expect(12'h060, 32'h0000_0100, 32'hFFFF_FFE0, "CPL_BASE locked while a ring is enabled");
    reg_write(12'h04C, 0);

    // completion ring consumer limits
    reg_write(12'h068, 2);
    write_expect(12'h074, 3, 0, "CPL_CONS beyond CPL_PROD ignored");
    write_expect(12'h074, 4, 0, "CPL_CONS at size ignored");

    // IRQ_STATUS and CPL_ERR hold nothing once the ring is empty again
    reg_write(12'h074, 0);
    write_expect(12'h080, 32'hF, 0, "IRQ_STATUS clear");
    write_expect(12'h090, 32'h1, 0, "CPL_ERR clear");
  endtask

  task automatic configure_rings(input int dec_log2, input int enc_log2, input int cpl_log2);
    setup_ring(0, DEC_BASE, dec_log2);
    setup_ring(1, ENC_BASE, enc_log2);
    setup_cpl(cpl_log2);
    sw_cons  = 0;
    sw_phase = 1;
    reg_write(12'h084, 0);
    reg_write(12'h088, 1);
    reg_write(12'h08C, 0);
    reg_write(12'h080, 32'h7);
  endtask

  task automatic test_traffic(input int jobs);
    configure_rings(3, 2, 3);
    enable_both();
    for (int n = 0; n < jobs; n++) begin
      automatic int ring = $urandom_range(0, 1);
      automatic int pick = $urandom_range(0, 9);
      if (pick < 7) submit(ring, legal_job(ring));
      else if (pick < 9) submit(ring, broken_job(ring));
      else submit(ring, legal_job(ring), $urandom_range(2, 3));
      if ($urandom_range(0, 2) == 0) service();
      if ($urandom_range(0, 7) == 0) wait_cycles($urandom_range(0, 200));
    end
    drain("traffic");
  endtask

  task automatic test_alternation();
    configure_rings(3, 3, 4);
    for (int n = 0; n < 6; n++) begin
      submit(0, legal_job(0), 0, 0);
      submit(1, legal_job(1), 0, 0);
    end
    reg_write(ring_reg(0, 'h10), tb_prod[0]);
    reg_write(ring_reg(1, 'h10), tb_prod[1]);

    // The fetch already decided when ring 0 comes on is not judged, and the
    // stages take every job at once so that neither ring waits for its slot.
    fast_downstream = 1;
    enable(1, 1);
    enable(0, 1);
    alternation_grace = 1;
    check_alternation = 1;
    drain("alternation");
    check_alternation = 0;
    fast_downstream   = 0;
  endtask

  // Decode jobs pass while the encoder takes nothing
  task automatic test_blocked_encoder();
    int base;
    configure_rings(3, 3, 4);
    hold_encoder = 1;
    enable_both();
    base = records_by_ring[0];
    submit(1, legal_job(1));
    submit(1, legal_job(1));
    for (int n = 0; n < 5; n++) submit(0, legal_job(0));
    wait (records_by_ring[0] == base + 5);
    if (ENCODER_EN && pipe[1].size() != 0) fail("encoder took a job while held");
    hold_encoder = 0;
    drain("blocked encoder");
  endtask

  // The completion ring keeps one slot empty and stalls behind it
  task automatic test_ring_full();
    configure_rings(3, 3, 2);
    enable_both();
    for (int n = 0; n < 6; n++) submit(n % 2, legal_job(n % 2));
    wait_cycles(3000);
    expect_reg(12'h070, 3, "CPL_PROD stops at size - 1");
    expect_reg(12'h00C, 1, "BUSY while stalled");
    drain("ring full");
  endtask

  task automatic test_cpl_error();
    logic [31:0] value;
    int          index;
    configure_rings(3, 3, 3);
    reg_write(12'h084, 32'h8);
    enable(0, 1);
    submit(0, legal_job(0));
    drain("before error");
    index = cpl_prod;
    cpl_fail_plan.push_back(2);
    submit(0, legal_job(0));
    wait (last_err_cycle > last_ok_cycle && cpl_fail_plan.size() == 0);
    wait_cycles(4);
    expect_irq_rise(last_err_cycle, 2, "CPL_WRITE");
    expect_reg(12'h090, 32'h21, "CPL_ERR valid with SLVERR");
    expect_reg(12'h094, index, "CPL_ERR_INDEX");
    reg_read(12'h080, value);
    if (!value[3]) fail("IRQ_STATUS.CPL_WRITE not set");
    expect_reg(12'h070, index, "CPL_PROD held");
    expect_reg(12'h00C, 1, "BUSY while held");
    wait_cycles(200);
    if (!irq) fail("irq dropped while CPL_ERR is set");
    expect_reg(12'h070, index, "CPL_PROD still held");

    // a second failure on the retry, then success
    cpl_fail_plan.push_back(3);
    reg_write(12'h090, 32'h1);
    wait (cpl_fail_plan.size() == 0);
    wait_cycles(60);
    expect_reg(12'h090, 32'h31, "CPL_ERR valid with DECERR");
    reg_write(12'h090, 32'h1);
    drain("after error");
    expect_reg(12'h090, 32'h30, "CPL_ERR cleared, RESP kept");
    reg_read(12'h080, value);
    if (value[3]) fail("IRQ_STATUS.CPL_WRITE after retry");
    reg_write(12'h084, 0);
  endtask

  // Software consumes records up to a slot
  task automatic consume_to(input int slot);
    reg_write(12'h074, slot);
    sw_cons         = slot;
    cpl_cons_newest = slot;
  endtask

  // Consume every record, then clear a cause that must no longer hold
  task automatic acknowledge_cause(input logic [31:0] cause, input string what);
    consume_to(cpl_prod);
    write_expect(12'h080, cause, 32'h0, what);
  endtask

  function automatic void expect_irq_rise(int reference, int latency, string cause);
    if (irq_rise_cycle != reference + latency) begin
      fail($sformatf(
           "%s interrupt after %0d cycles, expected %0d", cause, irq_rise_cycle - reference, latency
           ));
    end
  endfunction

  task automatic test_interrupts();
    int base;
    configure_rings(3, 3, 4);
    inject_dma_errors = 0;
    enable(0, 1);

    // COUNT
    reg_write(12'h088, 3);
    reg_write(12'h084, 32'h1);
    base = records;
    submit(0, legal_job(0));
    submit(0, legal_job(0));
    wait (records == base + 2);
    wait_cycles(50);
    if (irq) fail("COUNT interrupt below the threshold");
    submit(0, legal_job(0));
    wait (records == base + 3);
    wait_cycles(5);
    expect_irq_rise(last_ok_cycle, 3, "COUNT");
    write_expect(12'h080, 32'h1, 32'h1, "COUNT stays while it holds");
    acknowledge_cause(32'h1, "COUNT cleared");
    wait_cycles(3);
    if (irq) fail("irq still set after COUNT cleared");

    // COUNT = 0 disables the cause
    reg_write(12'h088, 0);
    submit(0, legal_job(0));
    wait (records == base + 4);
    wait_cycles(20);
    if (irq) fail("COUNT interrupt with COAL_COUNT 0");
    consume_to(cpl_prod);

    // TIMER
    reg_write(12'h08C, 100);
    reg_write(12'h084, 32'h2);
    submit(0, legal_job(0));
    wait (records == base + 5);
    wait_cycles(110);
    expect_irq_rise(last_ok_cycle, 100 + 3, "TIMER");
    expect_reg(12'h080, 32'h2, "TIMER set");
    acknowledge_cause(32'h2, "TIMER cleared");

    // a CPL_CONS write restarts the age
    submit(0, legal_job(0));
    submit(0, legal_job(0));
    wait (records == base + 7);
    consume_to((cpl_prod + 15) % 16);
    reg_write(12'h080, 32'h2);
    wait_cycles(50);
    expect_reg(12'h080, 32'h0, "TIMER restarted by CPL_CONS");
    wait_cycles(80);
    expect_reg(12'h080, 32'h2, "TIMER after restart");
    consume_to(cpl_prod);
    reg_write(12'h080, 32'h2);
    reg_write(12'h08C, 0);

    // ERROR at once, independent of the count
    reg_write(12'h088, 16'hFFFF);
    reg_write(12'h084, 32'h4);
    submit(0, bad_job(0));
    wait (records == base + 8);
    wait_cycles(5);
    expect_irq_rise(last_ok_cycle, 3, "ERROR");
    submit(0, legal_job(0));
    wait (records == base + 9);
    acknowledge_cause(32'h4, "ERROR cleared once consumed");

    // a pending error survives a W1C while unconsumed
    submit(0, legal_job(0));
    submit(0, bad_job(0));
    wait (records == base + 11);
    reg_write(12'h074, (cpl_prod + 15) % 16);
    write_expect(12'h080, 32'h4, 32'h4, "ERROR kept while pending");
    acknowledge_cause(32'h4, "ERROR cleared");
    reg_write(12'h084, 0);
    reg_write(12'h088, 1);
    drain("interrupts");
    inject_dma_errors = 1;
  endtask

  typedef enum {
    BAD_FIELD,
    UNSUPPORTED,
    FETCH_ERR,
    DMA_ERR
  } error_kind_e;

  // ERROR follows every status other than OK at the latency of section 6,
  // and clears once no such record is pending, also when a later record
  // takes the slot of the error record
  task automatic test_error_causes();
    int error_slot;
    int size;
    int base;
    int checked = 0;
    configure_rings(3, 3, 2);
    inject_dma_errors = 0;
    reg_write(12'h088, 0);
    reg_write(12'h084, 32'h4);
    enable_both();

    for (int ring = 0; ring < 2; ring++) begin
      for (int kind_number = BAD_FIELD; kind_number <= DMA_ERR; kind_number++) begin
        automatic error_kind_e kind = error_kind_e'(kind_number);
        automatic fields_t f = legal_job(ring);
        automatic string what = $sformatf("ERROR on %s, ring %0d", kind.name(), ring);
        // without the encoder every readable descriptor of ring 1 is UNSUPPORTED
        if (ring == 1 && !ENCODER_EN && kind inside {BAD_FIELD, DMA_ERR}) continue;
        base = records;
        unique case (kind)
          BAD_FIELD: submit(ring, bad_job(ring));
          UNSUPPORTED: begin
            // reachable only with an option left out
            if (ring == 0 && TABLE_EN || ring == 1 && ENCODER_EN) continue;
            f.ilv = 1;
            submit(ring, f);
          end
          FETCH_ERR: submit(ring, f, 2);
          default: begin
            force_dma_error[ring] = 1;
            submit(ring, f);
          end
        endcase
        wait (records == base + 1);
        wait_cycles(5);
        expect_irq_rise(last_ok_cycle, 3, what);
        expect_reg(12'h080, 32'h4, what);
        acknowledge_cause(32'h4, $sformatf("%s cleared once consumed", what));
        wait_cycles(3);
        if (irq) fail($sformatf("%s: irq still set after ERROR cleared", what));
        checked++;
      end
    end
    $display("error records checked for ERROR: %0d", checked);
    if (checked != 6) fail($sformatf("%0d error records checked, expected 6", checked));

    // An OK record in the slot of a consumed error record is not an error
    size = 1 << cpl_size;
    base = records;
    submit(0, bad_job(0));
    wait (records == base + 1);
    error_slot = (cpl_prod + size - 1) % size;
    acknowledge_cause(32'h4, "ERROR cleared before the wrap");
    for (int n = 0; n < size; n++) begin
      base = records;
      submit(0, legal_job(0));
      wait (records == base + 1);
      if (n < size - 1) consume_to(cpl_prod);
    end
    if ((cpl_prod + size - 1) % size != error_slot) fail("the wrap missed the error record's slot");
    wait_cycles(5);
    write_expect(12'h080, 32'h4, 32'h0, "ERROR with an OK record in the error record's slot");
    wait_cycles(3);
    if (irq) fail("irq set with no error record pending");
    reg_write(12'h084, 0);
    reg_write(12'h088, 1);
    drain("error causes");
    inject_dma_errors = 1;
  endtask

  // Waits until no descriptor read of the ring is in flight
  task automatic wait_quiet(input int ring);
    logic [31:0] value;
    int          polls = 0;
    do begin
      reg_read(ring_reg(ring, 'h0C), value);
      polls++;
    end while (value[16] && polls < 1000);
    if (value[16]) fail($sformatf("ring %0d stays ACTIVE", ring));
  endtask

  // Drops the descriptors at and above CONS from the expected jobs, since
  // the specification says that none of them was consumed
  task automatic forget_from_cons(input int ring, output int cons);
    logic [31:0] value;
    int          kept;
    reg_read(ring_reg(ring, 'h14), value);
    cons = int'(value[15:0]);
    if (tb_fetch[ring] != cons) begin
      fail($sformatf("ring %0d CONS %0d after the reads, model %0d", ring, cons, tb_fetch[ring]));
    end
    kept = 0;
    while (kept < submitted[ring].size() && submitted[ring][kept].index != cons) kept++;
    while (submitted[ring].size() > kept) void'(submitted[ring].pop_back());
  endtask

  // The decode ring is filled behind a held decoder with slow reads, and
  // ENABLE is cleared once a read is in flight
  task automatic disable_during_reads(input int dec_log2, input int jobs, input int read_delay);
    configure_rings(dec_log2, 3, 6);
    hold_decoder     = 1;
    fetch_wait_extra = read_delay;
    enable(0, 1);
    for (int n = 0; n < jobs; n++) submit(0, legal_job(0), 0, n == jobs - 1);
    wait (rd_queue.size() != 0);
    enable(0, 0);
  endtask

  // Reads run out and CONS is taken as the end of the consumed jobs
  task automatic settle_disabled(output int cons);
    fetch_wait_extra = 0;
    wait_quiet(0);
    forget_from_cons(0, cons);
  endtask

  // ENABLE cleared with a full queue and reads in flight. BASE waits for
  // ACTIVE, queued jobs complete with their old indexes, and descriptors from
  // CONS on are never consumed.
  task automatic test_disable_prefetched();
    int cons;
    int left;
    disable_during_reads(5, 28, 300);
    expect_reg(ring_reg(0, 'h0C), 32'h0001_0000, "ACTIVE with a read in flight");
    write_expect(12'h020, MOVED_BASE[31:0], DEC_BASE[31:0], "BASE ignored while ACTIVE");
    write_expect(12'h028, 4, 5, "SIZE ignored while ACTIVE");
    expect_reg(12'h030, 28, "PROD kept while ACTIVE");
    settle_disabled(cons);
    left = 28 - cons;
    if (left == 0) fail("every descriptor was read, so none was left behind");

    reg_write(12'h020, MOVED_BASE[31:0]);
    reg_write(12'h024, 32'(MOVED_BASE[47:32]));
    expect_reg(12'h020, MOVED_BASE[31:0], "BASE accepted once quiet");
    expect_reg(12'h030, 0, "PROD zeroed");
    expect_reg(12'h034, 0, "CONS zeroed");
    ring_base[0] = MOVED_BASE;
    tb_prod[0]   = 0;
    tb_fetch[0]  = 0;
    hold_decoder = 0;
    drain("queued before the move");

    enable(0, 1);
    for (int n = 0; n < left; n++) submit(0, legal_job(0));
    drain("moved ring");
    $display("disable with prefetch: %0d consumed, %0d posted again", cons, left);
  endtask

  // A smaller ring after a resize, with the old ring's jobs still queued
  task automatic test_resize_prefetched();
    int cons;
    disable_during_reads(4, 15, 200);
    write_expect(12'h028, 2, 4, "SIZE ignored while ACTIVE");
    settle_disabled(cons);
    if (cons != 15) fail($sformatf("CONS %0d, all 15 fit in the queue and checkers", cons));
    write_expect(12'h028, 2, 2, "SIZE accepted once quiet");
    expect_reg(12'h034, 0, "CONS zeroed by SIZE");
    ring_size[0] = 2;
    tb_prod[0]   = 0;
    tb_fetch[0]  = 0;
    enable(0, 1);
    for (int n = 0; n < 2; n++) submit(0, legal_job(0));
    hold_decoder = 0;
    for (int n = 0; n < 6; n++) submit(0, legal_job(0));
    drain("resized ring");
  endtask

  task automatic clear_read_log(input int ring);
    rd_log_first[ring].delete();
    rd_log_count[ring].delete();
  endtask

  // Descriptor reads of a ring since its log was cleared, first and count
  task automatic expect_reads(input int ring, input int want_first[], input int want_count[],
                              input string what);
    if (rd_log_first[ring].size() != want_first.size()) begin
      fail($sformatf(
           "%0d reads %s, expected %0d", rd_log_first[ring].size(), what, want_first.size()));
      return;
    end
    foreach (want_first[i]) begin
      if (rd_log_first[ring][i] != want_first[i] || rd_log_count[ring][i] != want_count[i]) begin
        fail($sformatf(
             "read %0d %s covers %0d from %0d, expected %0d from %0d",
             i,
             what,
             rd_log_count[ring][i],
             rd_log_first[ring][i],
             want_count[i],
             want_first[i]
             ));
      end
    end
  endtask

  // A read stops at the ring end and the next one starts at index 0
  task automatic test_prefetch_wrap();
    int want_first[] = '{5, 0};
    int want_count[] = '{3, 4};
    configure_rings(3, 3, 5);
    enable(0, 1);
    for (int n = 0; n < 5; n++) submit(0, legal_job(0));
    drain("wrap setup");
    clear_read_log(0);
    for (int n = 0; n < 7; n++) submit(0, legal_job(0), 0, n == 6);
    drain("prefetch wrap");
    expect_reads(0, want_first, want_count, "across the wrap");
  endtask

  // Producer index written in steps while reads are in flight
  task automatic test_doorbell_burst();
    int total = 0;
    int widest = 0;
    configure_rings(4, 3, 5);
    fetch_wait_extra = 300;
    enable(0, 1);
    clear_read_log(0);
    for (int n = 0; n < 6; n++) submit(0, legal_job(0), 0, 0);
    reg_write(ring_reg(0, 'h10), 1);
    wait (rd_queue.size() != 0);
    reg_write(ring_reg(0, 'h10), 3);
    reg_write(ring_reg(0, 'h10), 3);
    wait_cycles(5);
    reg_write(ring_reg(0, 'h10), 3);
    reg_write(ring_reg(0, 'h10), 6);
    fetch_wait_extra = 0;
    drain("doorbell burst");
    foreach (rd_log_count[0][i]) begin
      total += rd_log_count[0][i];
      if (rd_log_count[0][i] > widest) widest = rd_log_count[0][i];
    end
    if (total != 6) fail($sformatf("%0d descriptors read for 6 posted", total));
    if (widest < 2) fail("no read covered more than one descriptor");
  endtask

  // Failing beats in the middle of multi-descriptor reads, with a second
  // read of the ring in flight
  task automatic test_fetch_err_mid();
    int want_first[] = '{0, 8, 4, 6};
    int want_count[] = '{8, 4, 8, 6};
    configure_rings(4, 3, 5);
    inject_dma_errors = 0;
    fetch_wait_extra  = 150;
    enable(0, 1);
    clear_read_log(0);
    for (int n = 0; n < 12; n++) begin
      automatic int resp = (n == 3) ? 2 : (n == 5) ? 3 : 0;
      submit(0, legal_job(0), resp, n == 11, (n == 3) ? 1 : 0);
    end
    drain("fetch error in a read");
    fetch_wait_extra  = 0;
    inject_dma_errors = 1;
    expect_reads(0, want_first, want_count, "around the failed beats");
  endtask

  // The completion ring fills while its first record is still in flight
  task automatic test_cpl_full_inflight();
    configure_rings(3, 3, 2);
    wr_wait_extra   = 150;
    fast_downstream = 1;
    enable_both();
    for (int n = 0; n < 12; n++) submit(n % 2, legal_job(n % 2), 0, 1);
    wait_cycles(2500);
    expect_reg(12'h070, 3, "CPL_PROD stops at size - 1");
    if (cpl_mem.exists(3)) fail("the empty slot of the completion ring was written");
    wr_wait_extra   = 0;
    fast_downstream = 0;
    drain("full ring in flight");
  endtask

  // A completion ring across a 4 KiB boundary with slow write responses, so
  // records wait at the boundary while earlier writes are in flight. Every
  // write stops at the boundary (checked in accept_write).
  task automatic test_cpl_page();
    // slots 0 to 7 end the page and slots 8 to 15 start the next
    cpl_base = 48'h0000_3000_0F00;
    page_starts = 0;
    configure_rings(3, 3, 4);
    wr_wait_extra   = 120;
    fast_downstream = 1;
    enable_both();
    for (int n = 0; n < 40; n++) begin
      submit(n % 2, legal_job(n % 2), 0, 1);
      if (n % 8 == 7) service();
    end
    drain("completion ring across a 4 KiB boundary");
    wr_wait_extra   = 0;
    fast_downstream = 0;
    if (page_starts < 2) begin
      fail($sformatf("%0d record writes started at the 4 KiB boundary", page_starts));
    end
    $display("record writes started at the 4 KiB boundary: %0d", page_starts);
    cpl_base = CPL_BASE;
  endtask

  // Twenty jobs held in both units and then let go at once, into record
  // writes that answer slowly. The hold is set before the rings are enabled,
  // because the stage models draw no random numbers while held. With
  // fail_multi the first write of two or more records fails and its first
  // half lands in memory.
  task automatic release_both_held(input bit enable_rings, input int wait_extra,
                                   input bit fail_multi);
    hold_decoder = 1;
    hold_encoder = 1;
    if (enable_rings) enable_both();
    for (int n = 0; n < 20; n++) submit(n % 2, legal_job(n % 2), 0, n >= 18);
    wait_cycles(600);
    wr_wait_extra   = wait_extra;
    fast_downstream = 1;
    if (fail_multi) begin
      wr_max_open     = 0;
      land_partial    = 1;
      fail_next_multi = 1;
    end
    hold_decoder = 0;
    hold_encoder = 0;
  endtask

  // A failed record write with later record writes in flight. The failed
  // write carries several records and its first half lands in memory, as
  // when the memory stores part of a burst that it answers with an error.
  task automatic test_cpl_error_inflight();
    logic [31:0] value;
    configure_rings(4, 4, 5);
    inject_dma_errors = 0;
    reg_write(12'h084, 32'h8);
    // The first write that carries two or more records fails. Which write
    // that is depends on how the block groups records into bursts.
    release_both_held(1, 400, 1);
    wait (!fail_next_multi);
    wait (wr_queue.size() == 0);
    wait_cycles(20);
    land_partial = 0;
    expect_reg(12'h090, 32'h21, "CPL_ERR valid with SLVERR");
    expect_reg(12'h094, wr_err_slot, "CPL_ERR_INDEX at the first record of the write");
    expect_reg(12'h070, wr_err_slot, "CPL_PROD held at the failed write");
    if (wr_max_open < 2) fail("no second record write was in flight at the error");
    if (wr_err_count < 2) fail("the failed write carried a single record");

    // records past CPL_PROD show the current phase, but CPL_CONS stays bounded
    service();
    write_expect(12'h074, (wr_err_slot + 1) % 32, wr_err_slot, "CPL_CONS beyond CPL_PROD ignored");

    wr_wait_extra = 0;
    reg_write(12'h090, 32'h1);
    drain("records in flight at an error");
    fast_downstream   = 0;
    inject_dma_errors = 1;
    reg_write(12'h084, 0);
    $display("record writes in flight at the error: %0d, records in the failed write: %0d",
             wr_max_open, wr_err_count);
  endtask

  // Records share the write after the one in flight while completions
  // trickle in, a full burst goes beside an open write, and the last records
  // of a stream go beside the write in flight
  task automatic test_cpl_share();
    int writes;
    configure_rings(4, 4, 5);
    inject_dma_errors = 0;
    wr_wait_extra     = 500;
    done_gap          = 100;
    partial_beside    = 0;
    writes            = cpl_writes;
    enable_both();
    for (int n = 0; n < 12; n++) submit(0, legal_job(0), 0, n == 11);
    drain("records trickling in");
    if (partial_beside == 0) fail("the last records waited for the write in flight");
    if (cpl_writes - writes > 6) fail("trickled records did not share writes");
    $display("12 trickled records in %0d writes, %0d of them beside an open write",
             cpl_writes - writes, partial_beside);

    done_gap    = 0;
    full_beside = 0;
    release_both_held(0, 300, 0);
    drain("records in a burst");
    if (full_beside == 0) fail("no full record write went beside an open write");
    wr_wait_extra     = 0;
    fast_downstream   = 0;
    inject_dma_errors = 1;
  endtask

  // Reset asserted for three cycles, with the model cleared
  task automatic enter_reset();
    rst_n <= 1'b0;
    wait_cycles(3);
    clear_model();
    records_by_ring = '{0, 0};
  endtask

  // Reset values, then jobs alternating between the rings
  task automatic traffic_after_reset(input int dec_log2, input int enc_log2, input int cpl_log2,
                                     input int jobs, input string what);
    test_reset_values();
    configure_rings(dec_log2, enc_log2, cpl_log2);
    enable_both();
    for (int n = 0; n < jobs; n++) submit(n % 2, legal_job(n % 2));
    drain(what);
    if (records_by_ring[0] != jobs / 2 || records_by_ring[1] != jobs / 2) begin
      fail($sformatf(
           "%s: %0d and %0d records, expected %0d on each ring",
           what,
           records_by_ring[0],
           records_by_ring[1],
           jobs / 2
           ));
    end
  endtask

  // Reset with the prefetch queues, checkers and record buffer occupied
  task automatic test_reset_queues_full();
    configure_rings(5, 5, 5);
    hold_decoder  = 1;
    wr_wait_extra = 3000;
    enable_both();
    for (int n = 0; n < 30; n++) submit(0, legal_job(0), 0, n == 29);
    for (int n = 0; n < 30; n++) submit(1, legal_job(1), 0, n == 29);
    wait_cycles(1500);
    expect_reg(12'h00C, 1, "BUSY before the reset");
    enter_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    traffic_after_reset(3, 3, 4, 10, "after a reset with full queues");
  endtask

  // CPL configuration is ignored while a job is held
  task automatic test_cpl_lock();
    configure_rings(3, 3, 4);
    enable(0, 1);
    cpl_fail_plan.push_back(2);
    submit(0, legal_job(0));
    wait (cpl_fail_plan.size() == 0);
    enable(0, 0);
    wait_cycles(50);
    write_expect(12'h068, 6, 4, "CPL_SIZE locked while busy");
    reg_write(12'h090, 1);
    drain("cpl lock");
    write_expect(12'h068, 5, 5, "CPL_SIZE accepted when idle");
    expect_reg(12'h070, 0, "CPL_PROD zeroed");
    expect_reg(12'h074, 0, "CPL_CONS zeroed");
    cpl_size = 5;
    cpl_prod = 0;
    cpl_phase = 1;
    cpl_cons_newest = 0;
    cpl_mem.delete();
    sw_cons  = 0;
    sw_phase = 1;
    enable(0, 1);
    for (int n = 0; n < 3; n++) submit(0, legal_job(0));
    drain("new completion ring");
  endtask

  // Reset in traffic, then an access in the first cycle after it
  task automatic test_reset_in_traffic();
    logic [31:0] value;
    configure_rings(3, 2, 3);
    enable_both();
    for (int n = 0; n < 5; n++) begin
      submit(0, legal_job(0));
      submit(1, legal_job(1));
    end
    wait_cycles($urandom_range(20, 300));

    // a write address without its data is left hanging across the reset
    awaddr  <= 12'h020;
    awvalid <= 1'b1;
    @(posedge clk);
    while (!awready) @(posedge clk);
    awvalid <= 1'b0;
    araddr  <= 12'h000;
    arvalid <= 1'b1;
    rready  <= 1'b0;
    @(posedge clk);
    while (!arready) @(posedge clk);
    arvalid <= 1'b0;

    enter_reset();

    // read presented in the first cycle with rst_n high
    rst_n   <= 1'b1;
    araddr  <= 12'h000;
    arvalid <= 1'b1;
    @(posedge clk);
    if (!arready) fail("read not accepted in the first cycle after reset");
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    rready <= 1'b0;
    if (rdata != 32'h5054_4443 || rresp != RESP_OKAY) fail("first read after reset");

    // a write in the first cycle after a second reset
    rst_n <= 1'b0;
    wait_cycles(2);
    rst_n   <= 1'b1;
    awaddr  <= 12'h084;
    awvalid <= 1'b1;
    wdata   <= 32'h5;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    @(posedge clk);
    if (!awready || !wready) fail("write not accepted in the first cycle after reset");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    expect_reg(12'h084, 5, "first write after reset");
    expect_reg(12'h020, 0, "hanging write address dropped");
    reg_write(12'h084, 0);

    traffic_after_reset(3, 2, 3, 12, "after reset");
  endtask

  // ===========================================================================
  // Write decision corners
  // ===========================================================================
  // Record writes accepted since mark, by first slot, record count and
  // whether another write was open (1) or none was (0)
  task automatic expect_writes(input int mark, input int want_first[], input int want_count[],
                               input int want_open[], input string what);
    if (wr_log.size() - mark < want_first.size()) begin
      fail($sformatf(
           "%s: %0d record writes, expected at least %0d",
           what,
           wr_log.size() - mark,
           want_first.size()
           ));
      return;
    end
    foreach (want_first[i]) begin
      automatic wr_log_t got = wr_log[mark+i];
      automatic string   where = "alone";
      if (want_open[i] != 0) where = "beside an open write";
      if (got.first != want_first[i] || got.count != want_count[i] ||
          (got.open != 0) != (want_open[i] != 0)) begin
        fail($sformatf(
             "%s: write %0d covers %0d from slot %0d beside %0d open, expected %0d from %0d %s",
             what,
             i,
             got.count,
             got.first,
             got.open,
             want_count[i],
             want_first[i],
             where
             ));
      end
    end
  endtask

  // Slow responses and a steady stream for the corners below
  task automatic slow_stream(input int response_wait);
    inject_dma_errors = 0;
    wr_wait_extra     = response_wait;
    fast_downstream   = 1;
    hold_decoder      = 0;
  endtask

  task automatic end_slow_stream();
    wr_wait_extra     = 0;
    fast_downstream   = 0;
    done_gap          = 0;
    inject_dma_errors = 1;
  endtask

  typedef enum {
    LAST_BAD_FIELD,
    LAST_FETCH_ERR,
    LAST_READ_AGAIN,
    LAST_DMA_ERR
  } last_kind_e;

  localparam int LAST_TAKE_CYCLES = 30;

  // Eleven decode jobs finish at least 20 cycles apart while the first record
  // write waits 600 cycles for its response. The first record goes alone,
  // the next eight share a full write beside it, and the last two go beside
  // it as soon as the last job is taken. The last job fails a check, a
  // descriptor read, or its data transfer, or it is read again after the
  // failed descriptor before it.
  task automatic last_job_fails(input last_kind_e kind);
    int    mark = wr_log.size();
    int    takes;
    int    late;
    int    want_first[] = '{0, 1, 9};
    int    want_count[] = '{1, 8, 2};
    int    want_open [] = '{0, 1, 1};
    string what = $sformatf("last job %s", kind.name());
    configure_rings(4, 3, 5);
    enable(0, 1);
    slow_stream(600);
    done_gap = 20;
    takes    = take_cycle.size();
    for (int n = 0; n < 11; n++) begin
      automatic fields_t f = legal_job(0);
      automatic int resp = 0;
      if (n == 10 && kind == LAST_BAD_FIELD) f = bad_job(0);
      if (n == 10 && kind == LAST_FETCH_ERR) resp = 2;
      if (n == 9 && kind == LAST_READ_AGAIN) resp = 3;
      submit(0, f, resp, n == 10, 1);
    end
    if (kind == LAST_DMA_ERR) begin
      wait (take_cycle.size() == takes + 10);
      force_dma_error[0] = 1;
    end
    drain(what);
    end_slow_stream();
    expect_writes(mark, want_first, want_count, want_open, what);
    if (take_cycle.size() != takes + 11) begin
      fail($sformatf("%s: %0d records taken, expected 11", what, take_cycle.size() - takes));
    end else if (wr_log.size() == mark + 3) begin
      late = wr_log[mark+2].cycle - take_cycle[takes+10];
      if (late > LAST_TAKE_CYCLES) begin
        fail($sformatf("%s: last record requested %0d cycles after its take", what, late));
      end
      $display("%s: last record requested %0d cycles after its take", what, late);
    end
  endtask

  task automatic test_cpl_last_fails();
    for (int kind = LAST_BAD_FIELD; kind <= LAST_DMA_ERR; kind++)
      last_job_fails(last_kind_e'(kind));
  endtask

  // Decode jobs wait behind a held decoder and are then released while every
  // record write waits 300 cycles for its response
  task automatic release_held_jobs(input int jobs);
    hold_decoder = 1;
    for (int n = 0; n < jobs; n++) submit(0, legal_job(0), 0, n == jobs - 1);
    wait_cycles(600);
    slow_stream(300);
  endtask

  // A 4 KiB boundary after slot 2 of the completion ring cuts the write of
  // slots 1 to 8. The cut write waits for the write in flight, the full
  // write from the boundary goes beside it, and the last seven go beside
  // that one once every job is taken.
  task automatic test_cpl_cut_page();
    int mark;
    int want_first[] = '{0, 1, 3, 11};
    int want_count[] = '{1, 2, 8, 7};
    int want_open [] = '{0, 0, 1, 1};
    cpl_base = 48'h0000_3000_0FA0;
    configure_rings(5, 3, 5);
    enable(0, 1);
    mark = wr_log.size();
    release_held_jobs(18);
    drain("record write cut at a 4 KiB boundary");
    end_slow_stream();
    expect_writes(mark, want_first, want_count, want_open, "record write cut at a 4 KiB boundary");
    cpl_base = CPL_BASE;
  endtask

  // The ring end after slot 15 cuts the write of slots 14 to 21. It waits
  // until the writes of slots 5 and 6 to 13 have their responses, and the
  // next write starts at slot 0 with the phase turned.
  task automatic test_cpl_cut_ring_end();
    int mark;
    int want_first[] = '{5, 6, 14, 0};
    int want_count[] = '{1, 8, 2, 7};
    int want_open [] = '{0, 1, 0, 1};
    configure_rings(5, 3, 4);
    enable(0, 1);
    for (int n = 0; n < 5; n++) submit(0, legal_job(0));
    drain("records before the ring end");
    mark = wr_log.size();
    release_held_jobs(18);
    drain("record write cut at the ring end");
    end_slow_stream();
    expect_writes(mark, want_first, want_count, want_open, "record write cut at the ring end");
  endtask

  // Completion rings of two and four slots, so no write can reach eight
  // records. Software first leaves the ring full for 1,500 cycles. Every
  // record taken must still be written, and none past the free slots.
  task automatic small_ring(input int cpl_log2);
    int    size = 1 << cpl_log2;
    int    mark;
    int    widest = 0;
    string what = $sformatf("completion ring of %0d", size);
    configure_rings(4, 3, cpl_log2);
    enable(0, 1);
    slow_stream(150);
    mark = wr_log.size();
    for (int n = 0; n < 12; n++) submit(0, legal_job(0), 0, n == 11);
    wait_cycles(1500);
    expect_reg(12'h070, size - 1, $sformatf("%s: CPL_PROD while software waits", what));
    if (take_seq != request_seq) begin
      fail($sformatf("%s: %0d records taken and not written", what, take_seq - request_seq));
    end
    drain(what);
    end_slow_stream();
    for (int i = mark; i < wr_log.size(); i++) begin
      if (wr_log[i].count > widest) widest = wr_log[i].count;
    end
    if (widest > size - 1) fail($sformatf("%s: a write of %0d records", what, widest));
    $display("%s: 12 records in %0d writes of at most %0d", what, wr_log.size() - mark, widest);
  endtask

  task automatic test_cpl_small_rings();
    small_ring(1);
    small_ring(2);
  endtask

  localparam int RETRY_CYCLES = 12;

  // A record write fails while jobs are ahead and a later write is in flight.
  // CPL_PROD stops at its first record, nothing is written until CPL_ERR is
  // cleared, and the retry starts at once from CPL_PROD. With the page cut
  // of the completion ring after slot 2, the full write from the boundary
  // fails after the cut write passed.
  task automatic error_ahead(input bit page_cut);
    int    index = page_cut ? 3 : 1;
    int    mark;
    int    clear_cycle;
    int    retry;
    string what = "full write fails with jobs ahead";
    if (page_cut) begin
      what     = "write at a page start fails with jobs ahead";
      cpl_base = 48'h0000_3000_0FA0;
    end
    configure_rings(5, 3, 5);
    reg_write(12'h084, 32'h8);
    enable(0, 1);
    mark = wr_log.size();
    cpl_fail_plan.push_back(0);
    if (page_cut) cpl_fail_plan.push_back(0);
    cpl_fail_plan.push_back(2);
    release_held_jobs(18);
    wait (cpl_fail_plan.size() == 0);
    wait (wr_queue.size() == 0);
    wait_cycles(100);
    expect_reg(12'h090, 32'h21, what);
    expect_reg(12'h094, index, $sformatf("%s: CPL_ERR_INDEX", what));
    expect_reg(12'h070, index, $sformatf("%s: CPL_PROD", what));
    if (wr_log.size() - mark != (page_cut ? 4 : 3)) begin
      fail($sformatf("%s: %0d writes before the retry", what, wr_log.size() - mark));
    end
    if (wr_log[$].cycle > last_err_cycle) fail($sformatf("%s: a write after the failure", what));

    reg_write(12'h090, 32'h1);
    clear_cycle = cycle;
    wait (!wr_hold);
    retry = wr_log[$].cycle - clear_cycle;
    if (wr_log[$].first != index || wr_log[$].count != 8 || retry > RETRY_CYCLES) begin
      fail($sformatf(
           "%s: retry of %0d from slot %0d %0d cycles after the clear",
           what,
           wr_log[$].count,
           wr_log[$].first,
           retry
           ));
    end
    drain(what);
    end_slow_stream();
    reg_write(12'h084, 0);
    cpl_base = CPL_BASE;
  endtask

  task automatic test_cpl_error_ahead();
    error_ahead(0);
    error_ahead(1);
  endtask

  // Reset while a failed write holds the records and jobs are ahead, and
  // again with two writes in flight and a partial group waiting. After each
  // reset the last records of a stream go beside the write in flight.
  task automatic test_reset_jobs_ahead();
    configure_rings(5, 3, 5);
    enable(0, 1);
    cpl_fail_plan.push_back(2);
    release_held_jobs(18);
    wait (cpl_fail_plan.size() == 0);
    wait_cycles(50);
    enter_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    test_reset_values();
    last_job_fails(LAST_BAD_FIELD);

    configure_rings(5, 3, 5);
    enable(0, 1);
    release_held_jobs(18);
    wait (wr_queue.size() == 2);
    wait_cycles(20);
    enter_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    test_reset_values();
    last_job_fails(LAST_FETCH_ERR);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    records = 0;
    records_by_ring = '{0, 0};
    last_ok_cycle = 0;
    last_err_cycle = 0;
    cpl_base = CPL_BASE;
    clear_model();
    wait_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset_values();
    test_register_access();
    test_traffic(RANDOM_JOBS);
    test_alternation();
    test_blocked_encoder();
    test_ring_full();
    test_cpl_error();
    test_interrupts();
    test_error_causes();
    test_disable_prefetched();
    test_resize_prefetched();
    test_prefetch_wrap();
    test_doorbell_burst();
    test_fetch_err_mid();
    test_cpl_full_inflight();
    test_cpl_page();
    test_cpl_error_inflight();
    test_cpl_share();
    test_cpl_last_fails();
    test_cpl_cut_page();
    test_cpl_cut_ring_end();
    test_cpl_small_rings();
    test_cpl_error_ahead();
    test_reset_jobs_ahead();
    test_reset_queues_full();
    test_cpl_lock();
    test_reset_in_traffic();

    $display("records %0d, after the mid-traffic reset %0d decode and %0d encode", records,
             records_by_ring[0], records_by_ring[1]);
    if (errors != 0) $fatal(1, "tb_jq FAILED with %0d errors", errors);
    $display("tb_jq PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_jq watchdog expired");
  end

endmodule
