// =============================================================================
// ptd_tb_bounds.sv : directed tests of fetch, error and record bounds
// =============================================================================

// Sibling instances u_axil, u_mem, u_irq, u_drv and u_tests are reached by
// upward name lookup.
module ptd_tb_bounds
  import ptd_tb_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk
);

  localparam longint unsigned DEC_RING = 64'h0000_0015_2000_0000;
  localparam longint unsigned ENC_RING = 64'h0000_0015_3000_0000;
  localparam longint unsigned CPL_RING = 64'h0000_0015_4000_0000;

  localparam longint unsigned JOB_TIMEOUT = 64'd4_000_000;
  localparam int unsigned PAGE_BYTES = 4096;

  // Prefetch queue of a ring
  localparam int unsigned QUEUE_DESCS = 16;

  // Records of one completion write at most
  localparam int unsigned CPL_WRITE_RECORDS = 8;

  // Jobs a ring can hold between CONS and its record behind a full
  // completion ring, and records taken but not yet written
  localparam int unsigned DEC_HELD = 25;
  localparam int unsigned ENC_HELD = ENCODER_EN ? 44 : 20;
  localparam int unsigned TAKEN_MAX = 16;

  localparam record_t DETAIL_BITS = record_t'(32'h0000_FF00) << (8 * 'h04);

  // ===========================================================================
  // Common set-up
  // ===========================================================================
  task automatic start_rings(input int unsigned dec_log2, input int unsigned enc_log2,
                             input longint unsigned cpl_base, input int unsigned cpl_log2);
    u_drv.setup_ring(0, DEC_RING, dec_log2);
    u_drv.setup_ring(1, ENC_RING, enc_log2);
    u_drv.setup_completion(cpl_base, cpl_log2);
    u_mem.mem.fill(cpl_base, CPL_BYTES << cpl_log2, 8'h00);
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Descriptors of a ring that the read log covers from a cycle on
  function automatic int unsigned ring_reads_from(input int ring, input longint unsigned from);
    longint unsigned base = u_drv.ring_base[ring];
    longint unsigned limit = base + longint'(u_drv.ring_size(ring)) * DESC_BYTES;
    int unsigned     beats = 0;
    foreach (u_mem.ar_log[i]) begin
      if (u_mem.ar_log[i].id != RID_DESC || u_mem.ar_log[i].when < from) continue;
      if (u_mem.ar_log[i].addr < base || u_mem.ar_log[i].addr >= limit) continue;
      beats += int'(u_mem.ar_log[i].len) + 1;
    end
    return beats * BEAT_BYTES / DESC_BYTES;
  endfunction

  // ===========================================================================
  // Descriptor reads after ENABLE is cleared
  // ===========================================================================
  // The AR channel is held before the doorbell, so the reads that the ring
  // starts wait in the manager when the write that clears ENABLE takes
  // effect. They may still be issued, up to the queue room of the ring. Once
  // ACTIVE reads clear, nothing more of the ring is read and CONS stays.
  task automatic test_fetch_disable_bound();
    localparam int unsigned JOBS = 60;
    longint unsigned        effect;
    longint unsigned        quiet_from;
    int unsigned            late;
    int unsigned            early;
    int unsigned            stopped;
    int unsigned            count;
    logic            [31:0] value;

    u_mem.rd_latency_min = 150;
    u_mem.rd_latency_max = 250;
    u_mem.log_ar = 1'b1;
    start_rings(7, 4, CPL_RING, 7);
    for (int i = 0; i < JOBS; i++) void'(u_tests.post_bad(0, 32'hD5_0000 + i));

    u_mem.ar_stall = 400;
    u_drv.doorbell(0);
    idle(100);
    if (u_mem.rd_bursts[RID_DESC] != 0) fail("a descriptor read passed the held AR channel");
    u_drv.enable_ring(0, 1'b0);
    effect = u_axil.accept_cycle + 2;

    u_tests.wait_ctrl_idle(0, JOB_TIMEOUT);
    quiet_from = cycle;
    late = ring_reads_from(0, effect);
    early = ring_reads_from(0, 0) - late;
    note($sformatf(
         "ring disabled: %0d descriptors read before the write took effect, %0d after", early, late
         ));
    if (late == 0) fail("no descriptor read was issued after ENABLE was cleared");
    if (late > QUEUE_DESCS) begin
      fail(
          $sformatf(
          "%0d descriptors read after ENABLE was cleared, section 3.3 allows %0d", late, QUEUE_DESCS
          ));
    end

    u_axil.read_ok(R_DEC_CONS, value);
    stopped = value[15:0];
    if (stopped != early + late) begin
      fail($sformatf("DEC_CONS %0d with ACTIVE clear, %0d descriptors read", stopped, early + late
           ));
    end

    // Nothing more once ACTIVE is clear
    u_drv.wait_records(stopped, JOB_TIMEOUT);
    idle(2000);
    u_drv.poll(count);
    if (count != 0)
      fail($sformatf("%0d jobs at or above DEC_CONS completed while disabled", count));
    if (ring_reads_from(0, quiet_from) != 0) fail("descriptor read after ACTIVE read clear");
    u_tests.expect_field(R_DEC_CONS, 32'(stopped), 32'hFFFF, "DEC_CONS while disabled");

    u_drv.enable_ring(0, 1'b1);
    u_tests.finish_jobs();
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
  endtask

  // ===========================================================================
  // Two failed transfers of one job
  // ===========================================================================
  int unsigned err_rd   [AXI_IDS];
  int unsigned err_wr   [AXI_IDS];
  bit          watching;

  initial begin
    watching = 1'b0;
    forever begin
      @(posedge clk);
      if (!watching) continue;
      if (u_mem.rvalid && u_mem.rready && u_mem.rresp != RESP_OKAY) begin
        err_rd[u_mem.rid]++;
      end
      if (u_mem.bvalid && u_mem.bready && u_mem.bresp != RESP_OKAY) begin
        err_wr[u_mem.bid]++;
      end
    end
  end

  function automatic void clear_errors();
    err_rd = '{default: 0};
    err_wr = '{default: 0};
  endfunction

  // Runs one job alone and returns its record. Every transfer of the job has
  // ended when its record is written.
  task automatic run_alone(input int ring, input desc_t d, output record_t record);
    int unsigned index = u_drv.next_index(ring);
    int unsigned slot = u_drv.cpl_cons;
    void'(u_drv.post(
        ring, desc_pack(d), record_error(d.tag, ring, index, ST_DMA_ERR, 0, 0), ~DETAIL_BITS
    ));
    clear_errors();
    watching = 1'b1;
    u_drv.doorbell(ring);
    u_drv.wait_records(u_drv.consumed + 1, JOB_TIMEOUT);
    watching = 1'b0;
    record   = u_mem.mem.read_record(u_drv.record_address(slot));
  endtask

  // DETAIL names one failed transfer with its own response, and only a
  // transfer that failed
  function automatic void check_detail(
      input string what, input record_t record, input int unsigned first,
      input logic [1:0] first_resp, input bit first_failed, input int unsigned second,
      input logic [1:0] second_resp, input bit second_failed, inout int unsigned named[2]);
    int unsigned detail = int'(record[8*'h05+:8]);
    if (!first_failed && !second_failed) fail($sformatf("%s: no transfer failed", what));
    if (first_failed && detail == xfer_detail(first, first_resp)) begin
      named[0]++;
    end else if (second_failed && detail == xfer_detail(second, second_resp)) begin
      named[1]++;
    end else begin
      fail($sformatf(
           "%s: DETAIL %02h, failed transfers %0d (%02h) %0d (%02h)",
           what,
           detail,
           first_failed,
           xfer_detail(
               first, first_resp
           ),
           second_failed,
           xfer_detail(
               second, second_resp
           )
           ));
    end
  endfunction

  task automatic test_dma_err_pair();
    localparam int unsigned JOBS = 16;
    desc_t                 d;
    record_t               record;
    logic            [1:0] resp_a;
    logic            [1:0] resp_b;
    int unsigned           named  [2];
    int unsigned           both;
    longint unsigned       low;

    if (!HARQ_EN || !SOFT_OUT_EN || !ENCODER_EN || !TABLE_EN) begin
      fail("dma_err_pair needs every build option");
    end
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 40;
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 40;
    u_drv.poll_gap = 4;
    start_rings(5, 5, CPL_RING, 6);

    // Input LLR and HARQ reads of a combining job, which start together
    named = '{0, 0};
    both  = 0;
    for (int n = 0; n < JOBS; n++) begin
      resp_a = n % 2 == 0 ? RESP_SLVERR : RESP_DECERR;
      resp_b = n % 2 == 0 ? RESP_DECERR : RESP_SLVERR;
      d = desc_decode_k40(32'hE2_0000 + n, 0, 0);
      d.harq_mode = 2'd2;
      u_tests.pool.attach_zero(d, 1'b0);
      d.harq_addr = u_tests.pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      low = d.in_addr + longint'($urandom_range(int'(d.e) - 1, 0));
      u_mem.mem.add_error_range(1'b0, low, low + 1, resp_a);
      low = d.harq_addr + longint'($urandom_range(ncb_of(d) - 1, 0));
      u_mem.mem.add_error_range(1'b0, low, low + 1, resp_b);
      run_alone(0, d, record);
      if (err_rd[RID_INPUT] != 0 && err_rd[RID_HARQ] != 0) both++;
      check_detail("input and HARQ reads", record, XFER_INPUT, resp_a, err_rd[RID_INPUT] != 0,
                   XFER_HARQ_RD, resp_b, err_rd[RID_HARQ] != 0, named);
      u_mem.mem.clear_error_ranges();
    end
    note($sformatf(
         "reads: both failed in %0d of %0d jobs, DETAIL named input %0d, HARQ %0d",
         both,
         JOBS,
         named[0],
         named[1]
         ));
    if (both == 0) fail("no job had both reads fail");

    // Hard-decision and soft-output writes of one job
    named = '{0, 0};
    both  = 0;
    for (int n = 0; n < JOBS; n++) begin
      resp_a = n % 2 == 0 ? RESP_DECERR : RESP_SLVERR;
      resp_b = n % 2 == 0 ? RESP_SLVERR : RESP_DECERR;
      d = desc_decode_k40(32'hE2_1000 + n, 0, 0);
      d.soft_out = 1'b1;
      u_tests.pool.attach_zero(d, 1'b0);
      u_mem.mem.add_error_range(1'b1, d.out_addr, d.out_addr + 5, resp_a);
      low = d.soft_addr + longint'($urandom_range(39, 0));
      u_mem.mem.add_error_range(1'b1, low, low + 1, resp_b);
      run_alone(0, d, record);
      if (err_wr[WID_HARD] != 0 && err_wr[WID_SOFT] != 0) both++;
      check_detail("hard-decision and soft-output writes", record, XFER_HARD, resp_a,
                   err_wr[WID_HARD] != 0, XFER_SOFT, resp_b, err_wr[WID_SOFT] != 0, named);
      u_mem.mem.clear_error_ranges();
    end
    note($sformatf(
         "writes: both failed in %0d of %0d jobs, DETAIL named hard %0d, soft %0d",
         both,
         JOBS,
         named[0],
         named[1]
         ));
    if (both == 0) fail("no job had both writes fail");

    // Input and table reads of a table-mode encode job share ID 4, so the
    // input read always fails first
    named = '{0, 0};
    for (int n = 0; n < 4; n++) begin
      resp_a = n % 2 == 0 ? RESP_SLVERR : RESP_DECERR;
      resp_b = n % 2 == 0 ? RESP_DECERR : RESP_SLVERR;
      d = desc_encode_k40(32'hE2_2000 + n);
      d.ilv_table = 1'b1;
      u_tests.pool.attach_zero(d, 1'b0);
      u_mem.mem.add_error_range(1'b0, d.in_addr, d.in_addr + 5, resp_a);
      low = d.table_addr + longint'($urandom_range(79, 0));
      u_mem.mem.add_error_range(1'b0, low, low + 1, resp_b);
      run_alone(1, d, record);
      if (err_rd[RID_ENC] < 2) fail("encoder input and table reads did not both fail");
      check_detail("encoder input and table reads", record, XFER_ENC_IN, resp_a, 1'b1, XFER_TABLE,
                   resp_b, 1'b0, named);
      u_mem.mem.clear_error_ranges();
    end

    u_tests.finish_jobs();
    u_drv.poll_gap = 16;
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // CONS ahead of records behind a full completion ring
  // ===========================================================================
  int unsigned cons_total [2];
  int unsigned recorded   [2];
  int unsigned lag_full   [2];
  int unsigned lag_any    [2];
  int unsigned full_reads;

  // Reads CPL_PROD, both CONS and CPL_PROD again, and checks the lag of each
  // ring when CPL_PROD held still across the reads
  task automatic check_lag(input int unsigned hw_cons);
    logic        [31:0] prod;
    logic        [31:0] prod_after;
    logic        [31:0] value;
    int unsigned        written                 [2];
    int unsigned        size = u_drv.cpl_size();
    int unsigned        lag;
    bit                 full;
    record_t            record;

    u_axil.read_ok(R_CPL_PROD, prod);
    for (int r = 0; r < 2; r++) begin
      u_axil.read_ok(ring_reg(r, OFS_CONS), value);
      cons_total[r] += (value[15:0] + u_drv.ring_size(
          r
      ) - cons_total[r] % u_drv.ring_size(
          r
      )) % u_drv.ring_size(
          r
      );
    end
    u_axil.read_ok(R_CPL_PROD, prod_after);
    if (prod_after != prod) return;

    // Records passed so far: those software has read and those up to CPL_PROD
    written = recorded;
    for (int unsigned s = u_drv.cpl_cons; s != prod[15:0]; s = (s + 1) % size) begin
      record = u_mem.mem.read_record(u_drv.record_address(s));
      written[record[8*'h06]]++;
    end
    full = (prod[15:0] + size - hw_cons) % size == size - 1;
    if (full) full_reads++;
    for (int r = 0; r < 2; r++) begin
      int unsigned held = r == 0 ? DEC_HELD : ENC_HELD;
      lag = cons_total[r] - written[r];
      if (full && lag > lag_full[r]) lag_full[r] = lag;
      if (lag > lag_any[r]) lag_any[r] = lag;
      if (full && lag > held) begin
        fail($sformatf(
             "ring %0d: CONS %0d descriptors ahead of its records behind a full ring, section 4.3 allows %0d",
             r,
             lag,
             held
             ));
      end
      if (lag > held + (TAKEN_MAX < size - 1 ? TAKEN_MAX : size - 1)) begin
        fail($sformatf("ring %0d: CONS %0d descriptors ahead of its records", r, lag));
      end
    end
  endtask

  task automatic test_cpl_full_cons();
    localparam int unsigned LOG2 = 2;
    localparam int unsigned JOBS = 90;
    int unsigned     hw_cons = 0;
    longint unsigned start;

    u_drv.auto_ack = 1'b0;
    start_rings(7, 7, CPL_RING, LOG2);
    cons_total = '{0, 0};
    recorded   = '{0, 0};
    lag_full   = '{0, 0};
    lag_any    = '{0, 0};
    full_reads = 0;
    for (int i = 0; i < JOBS; i++) begin
      void'(u_tests.post_plain(0, 32'hCC_0000 + i));
      void'(u_tests.post_plain(1, 32'hCC_1000 + i));
    end
    u_drv.doorbell(0);
    u_drv.doorbell(1);

    // Let every queue fill behind the full ring
    start = cycle;
    while (cycle - start < 30000) check_lag(hw_cons);
    note($sformatf(
         "full ring: decode ring %0d and encode ring %0d descriptors ahead of their records",
         lag_full[0],
         lag_full[1]
         ));

    // Free one slot at a time
    while (u_drv.consumed < 2 * JOBS) begin
      u_drv.wait_records(u_drv.consumed + 1, JOB_TIMEOUT);
      recorded[u_drv.last_record[8*'h06]]++;
      hw_cons = u_drv.cpl_cons;
      u_drv.reg_write(R_CPL_CONS, 32'(hw_cons));
      repeat ($urandom_range(3, 0)) check_lag(hw_cons);
    end
    note($sformatf(
         "largest lag: %0d and %0d with the ring full (%0d reads), %0d and %0d at any time",
         lag_full[0],
         lag_full[1],
         full_reads,
         lag_any[0],
         lag_any[1]
         ));
    if (full_reads == 0) fail("the completion ring was never seen full");
    u_drv.auto_ack = 1'b1;
    u_tests.finish_jobs();
  endtask

  // ===========================================================================
  // Record writes that meet at a 4 KiB boundary
  // ===========================================================================
  // The completion ring straddles a page. Records of quick failing jobs
  // pile up behind slow write responses, so writes want to run across the
  // boundary. The interrupt reference (+irq_ref) times CPL_PROD and irq on
  // each burst as a write of its own.
  int unsigned     cpl_bursts;
  int unsigned     page_meets;
  longint unsigned page_end;
  bit              page_watch;

  initial begin
    page_watch = 1'b0;
    forever begin
      @(posedge clk);
      if (!page_watch || !(u_mem.awvalid && u_mem.awready && u_mem.awid == WID_CPL)) continue;
      cpl_bursts++;
      if (int'(u_mem.awlen) + 1 > CPL_WRITE_RECORDS) begin
        fail($sformatf(
             "completion write of %0d records, section 4.3 allows %0d",
             int'(u_mem.awlen) + 1,
             CPL_WRITE_RECORDS
             ));
      end
      if (longint'(u_mem.awaddr) == page_end) page_meets++;
      page_end = longint'(u_mem.awaddr) + (longint'(u_mem.awlen) + 1) * CPL_BYTES;
      if (page_end % PAGE_BYTES != 0) page_end = 0;
    end
  end

  // An interrupt handler: wait for irq, read IRQ_STATUS, take the records up
  // to CPL_PROD, write CPL_CONS and clear the causes
  task automatic handle_until(input int unsigned total);
    logic [31:0] status;
    int unsigned count;
    while (u_drv.consumed < total) begin
      u_irq.wait_level(1'b1, 32'(JOB_TIMEOUT), "records of the round");
      u_axil.read_ok(R_IRQ_STATUS, status);
      u_drv.poll(count, total);
      u_drv.reg_write(R_IRQ_STATUS, status & (IRQ_COUNT | IRQ_TIMER));
      idle($urandom_range(20, 0));
    end
  endtask

  task automatic wait_cpl_error(input longint unsigned timeout);
    logic [31:0] value;
    longint unsigned start = cycle;
    do begin
      u_axil.read_ok(R_CPL_ERR, value);
      if (cycle - start > timeout) fail("no completion write failed");
    end while ((value & CPL_ERR_VALID) == 0);
  endtask

  task automatic test_cpl_page();
    localparam int unsigned LOG2 = 3;
    localparam int unsigned ROUNDS = 24;
    localparam longint unsigned BASE = CPL_RING + PAGE_BYTES - 4 * CPL_BYTES;

    cpl_bursts = 0;
    page_meets = 0;
    page_end   = 0;
    page_watch = 1'b1;
    start_rings(6, 6, BASE, LOG2);
    u_tests.set_coalescing(2, 40, IRQ_COUNT | IRQ_TIMER);
    for (int round = 0; round < ROUNDS; round++) begin
      for (int i = 0; i < 5; i++) begin
        void'(u_tests.post_bad(i % 2, 32'hCB_0000 + 32'(round * 16 + i)));
      end
      u_drv.doorbell(0);
      u_drv.doorbell(1);
      handle_until(u_drv.consumed + 5);
    end

    // The write that starts at the boundary fails, and the one before it
    // passes its records
    if (u_drv.cpl_cons != 0) fail("the rounds did not end at slot 0");
    u_mem.mem.add_error_range(1'b1, BASE + 4 * CPL_BYTES, BASE + 5 * CPL_BYTES, RESP_SLVERR);
    for (int i = 0; i < 6; i++) void'(u_tests.post_bad(i % 2, 32'hCB_1000 + i));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    wait_cpl_error(JOB_TIMEOUT);
    u_tests.expect_reg(R_CPL_ERR_INDEX, 32'h4, "CPL_ERR_INDEX after the write at the boundary");
    u_tests.expect_reg(R_CPL_PROD, 32'h4, "CPL_PROD after the write at the boundary");
    u_mem.mem.clear_error_ranges();
    u_drv.reg_write(R_CPL_ERR, CPL_ERR_VALID);
    handle_until(u_drv.consumed + 6);

    u_tests.finish_jobs();
    page_watch = 1'b0;
    note($sformatf(
         "%0d completion writes, %0d pairs met at a 4 KiB boundary", cpl_bursts, page_meets));
    if (page_meets < ROUNDS / 2) fail("too few completion writes met at the 4 KiB boundary");
  endtask

  // ===========================================================================
  // Bursts after an error response
  // ===========================================================================
  // Each round runs one job alone whose long transfer fails on its first
  // 32-beat burst, under a fixed memory latency and a pause of the address
  // ready after that burst. The pause keeps the next burst waiting on the
  // channel when the error returns, so the one behind it is still in the
  // manager.
  localparam int unsigned LATE_RD = 0;
  localparam int unsigned LATE_WR = 1;
  localparam int unsigned LATE_LONG_K = 6144;
  localparam int unsigned LATE_LONG_E = 30720;

  typedef enum int unsigned {
    LATE_INPUT,
    LATE_HARQ_RD,
    LATE_TABLE,
    LATE_HARQ_WB,
    LATE_SOFT,
    LATE_HARD,
    LATE_ENC_OUT
  } late_xfer_t;

  int unsigned late_seen;
  int unsigned late_hit;

  function automatic string late_name(input late_xfer_t xfer);
    case (xfer)
      LATE_INPUT:   return "input read";
      LATE_HARQ_RD: return "HARQ read";
      LATE_TABLE:   return "table read";
      LATE_HARQ_WB: return "HARQ write-back";
      LATE_SOFT:    return "soft-output write";
      LATE_HARD:    return "hard-decision write";
      default:      return "encoder output write";
    endcase
  endfunction

  function automatic bit late_present(input late_xfer_t xfer);
    case (xfer)
      LATE_HARQ_RD, LATE_HARQ_WB: return HARQ_EN;
      LATE_TABLE:                 return TABLE_EN;
      LATE_SOFT:                  return SOFT_OUT_EN;
      LATE_ENC_OUT:               return ENCODER_EN;
      default:                    return 1'b1;
    endcase
  endfunction

  // Buffer at the start of a fresh 4 KiB page, so every burst but the last
  // of a page has 32 beats. The hard decisions of a decode job are too short
  // for that and start 256 bytes below a boundary instead.
  function automatic longint unsigned page_buffer(input int unsigned bytes,
                                                  input int unsigned below);
    longint unsigned addr = u_tests.pool.alloc(bytes + 2 * PAGE_BYTES);
    addr = (addr + PAGE_BYTES) & ~longint'(PAGE_BYTES - 1);
    addr -= longint'(below);
    u_mem.mem.fill(addr, bytes, 8'h00);
    return addr;
  endfunction

  task automatic late_round(input late_xfer_t xfer, input int unsigned latency,
                            input int unsigned pause, input logic [1:0] resp,
                            input logic [31:0] tag);
    desc_t           d;
    int              ring;
    int unsigned     dir;
    int unsigned     id;
    int unsigned     code;
    int unsigned     harq_state;
    longint unsigned low;
    int unsigned     index;
    record_t         expected;
    int unsigned     later_before;
    int unsigned     waiting_before;
    int unsigned     later;
    int unsigned     waiting;

    ring = xfer == LATE_ENC_OUT ? 1 : 0;
    harq_state = 0;
    if (ring == 1) begin
      d = desc_encode_k40(tag);
      d.k = 13'(LATE_LONG_K);
      d.f1 = 13'd263;
      d.f2 = 13'd480;
      d.e = 16'(LATE_LONG_E);
    end else begin
      d   = desc_decode_long(tag, 1);
      d.e = 16'(LATE_LONG_E);
    end
    d.harq_mode = xfer == LATE_HARQ_RD ? 2'd2 : (xfer == LATE_HARQ_WB ? 2'd1 : 2'd0);
    d.soft_out  = xfer == LATE_SOFT;
    d.ilv_table = xfer == LATE_TABLE;
    u_tests.pool.attach_zero(d, 1'b0);

    case (xfer)
      LATE_INPUT: begin
        d.in_addr = page_buffer(int'(d.e), 0);
        low = d.in_addr;
        dir = LATE_RD;
        id = RID_INPUT;
        code = XFER_INPUT;
      end
      LATE_HARQ_RD: begin
        d.harq_addr = page_buffer(ncb_of(d), 0);
        low = d.harq_addr;
        dir = LATE_RD;
        id = RID_HARQ;
        code = XFER_HARQ_RD;
      end
      LATE_TABLE: begin
        d.table_addr = page_buffer(2 * int'(d.k), 0);
        for (int j = 0; j < int'(d.k); j++) begin
          u_mem.mem.write_byte(d.table_addr + longint'(2 * j), 8'(j));
          u_mem.mem.write_byte(d.table_addr + longint'(2 * j + 1), 8'(j >> 8));
        end
        low  = d.table_addr;
        dir  = LATE_RD;
        id   = RID_TABLE;
        code = XFER_TABLE;
      end
      LATE_HARQ_WB: begin
        d.harq_addr = page_buffer(ncb_of(d), 0);
        low = d.harq_addr;
        harq_state = 2;
        dir = LATE_WR;
        id = WID_HARQ;
        code = XFER_HARQ_WR;
      end
      LATE_SOFT: begin
        d.soft_addr = page_buffer(int'(d.k), 0);
        low = d.soft_addr;
        dir = LATE_WR;
        id = WID_SOFT;
        code = XFER_SOFT;
      end
      LATE_HARD: begin
        d.out_addr = page_buffer(int'(d.k) / 8, 256);
        low = d.out_addr;
        dir = LATE_WR;
        id = WID_HARD;
        code = XFER_HARD;
      end
      default: begin
        d.out_addr = page_buffer((int'(d.e) + 7) / 8, 0);
        low = d.out_addr;
        dir = LATE_WR;
        id = WID_ENC;
        code = XFER_ENC_OUT;
      end
    endcase
    u_mem.mem.add_error_range(dir == LATE_WR, low, low + 1, resp);

    // Memory of the round
    u_mem.rd_latency_min = latency;
    u_mem.rd_latency_max = latency;
    u_mem.wr_latency_min = latency;
    u_mem.wr_latency_max = latency;
    if (dir == LATE_RD) begin
      u_mem.ar_pause_id     = int'(id);
      u_mem.ar_pause_after  = u_mem.rd_bursts[id] + 1;
      u_mem.ar_pause_cycles = pause;
    end else begin
      u_mem.aw_pause_id     = int'(id);
      u_mem.aw_pause_after  = u_mem.wr_bursts[id] + 1;
      u_mem.aw_pause_cycles = pause;
    end

    later_before = u_axi_chk.later_bursts[dir];
    waiting_before = u_axi_chk.waiting_bursts[dir];
    index = u_drv.next_index(ring);
    expected = record_error(d.tag, ring, index, ST_DMA_ERR, xfer_detail(code, resp), harq_state);
    void'(u_drv.post(ring, desc_pack(d), expected));
    u_drv.doorbell(ring);
    u_drv.wait_records(u_drv.consumed + 1, JOB_TIMEOUT);
    u_drv.check_idle(200);

    later   = u_axi_chk.later_bursts[dir] - later_before;
    waiting = u_axi_chk.waiting_bursts[dir] - waiting_before;
    late_seen += later;
    if (later != 0) late_hit++;
    note($sformatf(
         "%s, latency %0d, pause %0d: %0d later bursts, %0d already requested",
         late_name(
             xfer
         ),
         latency,
         pause,
         later,
         waiting
         ));
    u_mem.mem.clear_error_ranges();
    u_mem.ar_pause_id = -1;
    u_mem.aw_pause_id = -1;
  endtask

  // Latencies and pauses of each kind. Encoder output is produced at 16
  // bits per cycle, about 512 cycles a burst, so its error must return late.
  // The second burst of the hard decisions is requested a fixed time after
  // the first, and only an error in the cycle before that leaves it queued,
  // so the latency is stepped one cycle at a time across that point.
  function automatic void late_settings(input late_xfer_t xfer, output int unsigned latencies[$],
                                        output int unsigned pauses[$]);
    case (xfer)
      LATE_HARQ_WB, LATE_SOFT: begin
        latencies = '{1, 4, 16, 40, 200};
        pauses    = '{0, 24, 40, 64, 96, 160, 300};
      end
      LATE_ENC_OUT: begin
        latencies = '{200, 400, 600, 800};
        pauses    = '{0, 300, 700, 1400};
      end
      LATE_HARD: begin
        latencies.delete();
        for (int unsigned l = 30; l <= 90; l++) latencies.push_back(l);
        pauses = '{400};
      end
      default: begin
        latencies = '{1, 2, 4, 8, 16, 40};
        pauses    = '{0, 3, 6, 12, 24, 48};
      end
    endcase
  endfunction

  task automatic test_late_burst();
    string       which;
    int unsigned dir;
    int unsigned latencies[$];
    int unsigned pauses   [$];
    late_xfer_t  kinds    [$];
    int unsigned single;
    int unsigned rounds;
    int unsigned seen;
    int unsigned hit;

    which = "rd";
    void'($value$plusargs("late_dir=%s", which));
    dir = which == "wr" ? LATE_WR : LATE_RD;
    if (dir == LATE_RD) kinds = '{LATE_INPUT, LATE_HARQ_RD, LATE_TABLE};
    else kinds = '{LATE_HARQ_WB, LATE_SOFT, LATE_ENC_OUT, LATE_HARD};

    u_mem.ready_pct      = 100;
    u_mem.w_ready_pct    = 100;
    u_mem.gap_pct        = 0;
    u_mem.stall_permille = 0;
    u_drv.poll_gap       = 4;
    start_rings(5, 5, CPL_RING, 7);

    rounds = 0;
    seen   = 0;
    hit    = 0;
    foreach (kinds[k]) begin
      if (!late_present(kinds[k])) continue;
      late_settings(kinds[k], latencies, pauses);
      if ($value$plusargs("late_lat=%d", single)) latencies = '{single};
      if ($value$plusargs("late_pause=%d", single)) pauses = '{single};
      late_seen = 0;
      late_hit  = 0;
      foreach (latencies[l]) begin
        foreach (pauses[p]) begin
          late_round(kinds[k], latencies[l], pauses[p], rounds % 2 == 0 ? RESP_SLVERR : RESP_DECERR,
                     32'hDA_0000 + 32'(rounds));
          rounds++;
        end
      end
      note($sformatf(
           "%s: %0d rounds, later bursts in %0d of them",
           late_name(
               kinds[k]
           ),
           latencies.size() * pauses.size(),
           late_hit
           ));
      seen += late_seen;
      hit += late_hit;
    end

    u_tests.finish_jobs();
    note($sformatf("%0d rounds, later bursts in %0d of them", rounds, hit));
    if (seen == 0) fail("no burst of a failed transfer was requested after its error response");
    u_drv.poll_gap       = 16;
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  string selected;
  event  start;
  bit    finished;

  initial finished = 1'b0;

  function automatic bit known(input string name);
    return name == "fetch_disable_bound" || name == "dma_err_pair" || name == "cpl_full_cons" ||
        name == "cpl_page" || name == "late_burst";
  endfunction

  task automatic run(input string name);
    selected = name;
    ->start;
    while (!finished) @(posedge clk);
  endtask

  initial begin
    @(start);
    if (selected == "fetch_disable_bound") begin
      test_fetch_disable_bound();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "dma_err_pair") begin
      test_dma_err_pair();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_full_cons") begin
      test_cpl_full_cons();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_page") begin
      test_cpl_page();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "late_burst") begin
      test_late_burst();
      finished = 1'b1;
    end
  end

endmodule
