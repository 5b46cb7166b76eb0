// =============================================================================
// ptd_tb_driver.sv : software model of rings and completion checks
// =============================================================================

// Sibling instances u_axil, u_mem, u_irq_check and u_tests are reached by
// upward name lookup.
module ptd_tb_driver
  import ptd_tb_pkg::*;
(
    input logic clk
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned BUS_DRAIN_CYCLES = 20000;

  // ===========================================================================
  // Software view
  // ===========================================================================
  longint unsigned ring_base      [RINGS];
  int unsigned     ring_log2      [RINGS];
  int unsigned     ring_prod      [RINGS];
  int unsigned     ring_written   [RINGS];
  bit              ring_enable    [RINGS];
  longint unsigned cpl_base;
  int unsigned     cpl_log2;
  int unsigned     cpl_cons;
  bit              cpl_phase;
  int unsigned     consumed;
  bit              auto_ack;
  int unsigned     poll_gap;

  record_board     board = new();
  record_t         last_record;

  // Performance window
  bit              doorbell_seen;
  longint unsigned first_doorbell;
  longint unsigned decode_bits;
  longint unsigned decode_job_bits[    $];
  longint unsigned encode_bits    [    $];

  function automatic void reset_view();
    for (int r = 0; r < RINGS; r++) begin
      ring_base[r]    = 0;
      ring_log2[r]    = 1;
      ring_prod[r]    = 0;
      ring_written[r] = 0;
      ring_enable[r]  = 1'b0;
    end
    board.clear();
    cpl_base      = 0;
    cpl_log2      = 1;
    cpl_cons      = 0;
    cpl_phase     = 1'b1;
    consumed      = 0;
    doorbell_seen = 1'b0;
    decode_bits   = 0;
    decode_job_bits.delete();
    encode_bits.delete();
  endfunction

  initial begin
    auto_ack = 1'b1;
    poll_gap = 16;
    void'($value$plusargs("poll_gap=%d", poll_gap));
    reset_view();
  end

  function automatic int unsigned ring_size(input int ring);
    return 1 << ring_log2[ring];
  endfunction

  function automatic int unsigned cpl_size();
    return 1 << cpl_log2;
  endfunction

  // ===========================================================================
  // Register access with a mirror of the ring set-up
  // ===========================================================================
  task automatic reg_write(input logic [11:0] offset, input logic [31:0] value);
    bit busy = 1'b0;
    u_axil.write_ok(offset, value);
    if (offset inside {R_CPL_BASE_LO, R_CPL_BASE_HI, R_CPL_SIZE} && !any_enabled()) begin
      busy_at_effect(busy);
    end
    observe_write(offset, value, busy);
  endtask

  // STATUS.BUSY in the cycle in which the last write took effect, from the
  // reference in the interrupt checker. The edge after that cycle is waited
  // for, so the reference has stepped through it.
  task automatic busy_at_effect(output bit busy);
    longint unsigned effect = u_axil.accept_cycle + WRITE_EFFECT;
    while (cycle <= effect) @(posedge clk);
    busy = u_irq_check.busy_at(effect);
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] value);
    u_axil.read_ok(offset, value);
  endtask

  function automatic bit any_enabled();
    return ring_enable[0] || ring_enable[1];
  endfunction

  // Follows the set-up rules of the register section for writes that were
  // accepted. A completion ring write also needs STATUS.BUSY clear.
  function automatic void observe_write(input logic [11:0] offset, input logic [31:0] value,
                                        input bit busy);
    for (int r = 0; r < RINGS; r++) begin
      if (offset == ring_reg(r, OFS_BASE_LO) && !ring_enable[r]) begin
        ring_base[r] = {ring_base[r][63:32], value & 32'hFFFF_FF80};
        ring_prod[r] = 0;
        ring_written[r] = 0;
      end
      if (offset == ring_reg(r, OFS_BASE_HI) && !ring_enable[r]) begin
        ring_base[r] = {16'd0, value[15:0], ring_base[r][31:0]};
        ring_prod[r] = 0;
        ring_written[r] = 0;
      end
      if (offset == ring_reg(r, OFS_SIZE) && !ring_enable[r] && value[3:0] != 0) begin
        ring_log2[r] = value[3:0];
        ring_prod[r] = 0;
        ring_written[r] = 0;
      end
      if (offset == ring_reg(r, OFS_CTRL)) ring_enable[r] = value[0];
      if (offset == ring_reg(r, OFS_PROD) && value[15:0] < ring_size(r)) begin
        count_jobs(r, value[15:0]);
        ring_prod[r] = value[15:0];
        if (!doorbell_seen) begin
          doorbell_seen  = 1'b1;
          first_doorbell = u_axil.accept_cycle;
        end
      end
    end
    if (!any_enabled() && !busy) begin
      if (offset == R_CPL_BASE_LO) begin
        cpl_base = {cpl_base[63:32], value & 32'hFFFF_FFE0};
        restart_completion();
      end
      if (offset == R_CPL_BASE_HI) begin
        cpl_base = {16'd0, value[15:0], cpl_base[31:0]};
        restart_completion();
      end
      if (offset == R_CPL_SIZE && value[3:0] != 0) begin
        cpl_log2 = value[3:0];
        restart_completion();
      end
    end
  endfunction

  function automatic void restart_completion();
    cpl_cons  = 0;
    cpl_phase = 1'b1;
  endfunction

  // Adds up the decoded bits of the descriptors a doorbell hands over
  function automatic void count_jobs(input int ring, input int unsigned new_prod);
    int unsigned index = ring_prod[ring];
    desc_bits_t  desc;
    while (index != new_prod) begin
      desc = u_mem.mem.read_desc(ring_base[ring] + longint'(index) * DESC_BYTES);
      if (ring == 0) begin
        decode_bits += longint'(desc[8*'h04+8+:13]);
        decode_job_bits.push_back(longint'(desc[8*'h04+8+:13]));
      end
      if (ring == 1) encode_bits.push_back(longint'(desc[8*'h10+:16]));
      index = (index + 1) % ring_size(ring);
    end
  endfunction

  // ===========================================================================
  // Ring set-up
  // ===========================================================================
  task automatic setup_ring(input int ring, input longint unsigned base, input int unsigned log2);
    reg_write(ring_reg(ring, OFS_BASE_LO), base[31:0]);
    reg_write(ring_reg(ring, OFS_BASE_HI), base[63:32]);
    reg_write(ring_reg(ring, OFS_SIZE), 32'(log2));
  endtask

  task automatic setup_completion(input longint unsigned base, input int unsigned log2);
    reg_write(R_CPL_BASE_LO, base[31:0]);
    reg_write(R_CPL_BASE_HI, base[63:32]);
    reg_write(R_CPL_SIZE, 32'(log2));
  endtask

  task automatic enable_ring(input int ring, input bit enable);
    reg_write(ring_reg(ring, OFS_CTRL), {31'd0, enable});
  endtask

  // ===========================================================================
  // Submission
  // ===========================================================================
  function automatic longint unsigned slot_address(input int ring, input int unsigned index);
    return ring_base[ring] + longint'(index) * DESC_BYTES;
  endfunction

  // Places a descriptor in the next free slot; the doorbell is separate
  function automatic int unsigned post(input int ring, input desc_bits_t desc,
                                       input record_t record, input record_t mask = '1);
    int unsigned index = ring_written[ring];
    u_mem.mem.write_desc(slot_address(ring, index), desc);
    u_tests.register_job(ring, desc, record);
    void'(post_expected(ring, record, mask));
    ring_written[ring] = (index + 1) % ring_size(ring);
    return index;
  endfunction

  function automatic int unsigned post_expected(input int ring, input record_t record,
                                                input record_t mask = '1);
    board.push(ring, record, mask);
    return board.pending(ring);
  endfunction

  task automatic doorbell(input int ring);
    reg_write(ring_reg(ring, OFS_PROD), 32'(ring_written[ring]));
  endtask

  function automatic int unsigned next_index(input int ring);
    return ring_written[ring];
  endfunction

  function automatic int unsigned pending(input int ring);
    return board.pending(ring);
  endfunction

  // ===========================================================================
  // Completion
  // ===========================================================================
  function automatic longint unsigned record_address(input int unsigned index);
    return cpl_base + longint'(index) * CPL_BYTES;
  endfunction

  // Checks the record at the software consumer index and steps over it
  function automatic void consume_one();
    string error;
    last_record = u_mem.mem.read_record(record_address(cpl_cons));
    error = board.check(cpl_cons, last_record, cpl_phase);
    if (error != "") fail(error);
    cpl_cons = (cpl_cons + 1) % cpl_size();
    if (cpl_cons == 0) cpl_phase = !cpl_phase;
    consumed++;
  endfunction

  // Reads CPL_PROD, checks new records up to a total, and acknowledges them
  task automatic poll(output int unsigned count, input int unsigned limit = '1);
    logic [31:0] prod;
    count = 0;
    reg_read(R_CPL_PROD, prod);
    if (prod[15:0] >= cpl_size()) fail($sformatf("CPL_PROD %0d outside the ring", prod));
    while (cpl_cons != prod[15:0] && consumed < limit) begin
      consume_one();
      count++;
    end
    if (count != 0 && auto_ack) reg_write(R_CPL_CONS, 32'(cpl_cons));
  endtask

  task automatic wait_records(input int unsigned total, input longint unsigned timeout);
    int unsigned     count;
    longint unsigned start = cycle;
    forever begin
      poll(count, total);
      if (consumed >= total) break;
      if (cycle - start > timeout) begin
        show_state();
        fail($sformatf("%0d of %0d records after %0d cycles", consumed, total, timeout));
      end
      repeat (poll_gap) @(posedge clk);
    end
  endtask

  // Waits for CPL_PROD to reach an index without consuming
  task automatic wait_prod(input int unsigned index, input longint unsigned timeout);
    logic [31:0] prod;
    longint unsigned start = cycle;
    forever begin
      reg_read(R_CPL_PROD, prod);
      if (prod[15:0] == index) break;
      if (cycle - start > timeout) begin
        fail($sformatf("CPL_PROD is %0d, not %0d, after %0d cycles", prod, index, timeout));
      end
      repeat (poll_gap) @(posedge clk);
    end
  endtask

  // Prints what software and the bus can see, before a timeout fails the run
  task automatic show_state();
    logic [31:0] value;
    string text = "";
    logic [11:0] regs[$] = '{
        R_STATUS,
        R_DEC_PROD,
        R_DEC_CONS,
        R_ENC_PROD,
        R_ENC_CONS,
        R_CPL_PROD,
        R_CPL_CONS,
        R_IRQ_STATUS,
        R_CPL_ERR
    };
    foreach (regs[i]) begin
      reg_read(regs[i], value);
      text = {text, $sformatf(" %03h=%0h", regs[i], value)};
    end
    note($sformatf("registers:%s", text));
    text = "";
    for (int id = 0; id < 5; id++) begin
      text = {
        text,
        $sformatf(
            " id%0d rd %0d/%0d wr %0d/%0d b %0d",
            id,
            u_mem.rd_bursts[id],
            u_mem.rd_beats[id],
            u_mem.wr_bursts[id],
            u_mem.wr_beats[id],
            u_mem.b_count[id]
        )
      };
    end
    note($sformatf("bursts/beats:%s", text));
    note($sformatf("outstanding: %0d reads, %0d writes", u_mem.rd_outstanding, u_mem.wr_outstanding
         ));
  endtask

  // ===========================================================================
  // End-of-run checks
  // ===========================================================================
  task automatic check_idle(input int unsigned settle);
    logic [31:0] value;
    logic [31:0] prod;
    int unsigned count;
    int unsigned drain;

    // Nothing beyond the expected records
    repeat (settle) @(posedge clk);
    poll(count);
    if (count != 0) fail($sformatf("%0d records beyond the expected ones", count));
    for (int r = 0; r < RINGS; r++) begin
      if (board.pending(r) != 0) begin
        fail($sformatf("%0d records of ring %0d never arrived", board.pending(r), r));
      end
    end

    // Rings drained
    for (int r = 0; r < RINGS; r++) begin
      reg_read(ring_reg(r, OFS_PROD), prod);
      reg_read(ring_reg(r, OFS_CONS), value);
      if (value[15:0] !== prod[15:0]) begin
        fail($sformatf("ring %0d not drained: PROD %0d CONS %0d", r, prod, value));
      end
    end
    reg_read(R_CPL_CONS, value);
    reg_read(R_CPL_PROD, prod);
    if (auto_ack && value[15:0] !== prod[15:0]) begin
      fail($sformatf("completion ring not drained: PROD %0d CONS %0d", prod, value));
    end

    // Idle block and bus. The other transfers of a job that failed on a DMA
    // error run to their end after its record, so the bus gets a bounded drain.
    reg_read(R_STATUS, value);
    if (value[0] !== 1'b0) fail($sformatf("STATUS.BUSY still set (%08h)", value));
    drain = 0;
    while (!u_mem.idle() && drain < BUS_DRAIN_CYCLES) begin
      @(posedge clk);
      drain++;
    end
    if (!u_mem.idle()) begin
      fail($sformatf(
           "AXI still active: %0d reads and %0d writes outstanding",
           u_mem.rd_outstanding,
           u_mem.wr_outstanding
           ));
    end
  endtask

  // Bits per cycle from the write response that carries completion record
  // first_record (counted from 1) to the one that carries the last, over the
  // jobs of the records after the first. Each record is one beat, and the
  // records of one ring are written in ring order, so the beats of the
  // responses count them off. Only streams of one ring without record errors
  // are timed this way.
  function automatic void steady_window(input int unsigned first_record,
                                        output longint unsigned cycles,
                                        output longint unsigned bits);
    longint unsigned done_at [$];
    longint unsigned job_bits[$];
    int unsigned     records;
    for (int n = 0; n < u_mem.b_log[WID_CPL].size(); n++) begin
      repeat (u_mem.b_log[WID_CPL][n].beats) done_at.push_back(u_mem.b_log[WID_CPL][n].when);
    end
    records = done_at.size();
    cycles  = 0;
    bits    = 0;
    if (decode_job_bits.size() != 0 && encode_bits.size() != 0) begin
      fail("steady window needs the jobs of one ring");
      return;
    end
    if (decode_job_bits.size() != 0) job_bits = decode_job_bits;
    else job_bits = encode_bits;
    if (first_record == 0 || records <= first_record || records != job_bits.size()) begin
      fail($sformatf(
           "no steady window from record %0d: %0d records, %0d jobs",
           first_record,
           records,
           job_bits.size()
           ));
      return;
    end
    cycles = done_at[records-1] - done_at[first_record-1];
    for (int n = first_record; n < records; n++) bits += job_bits[n];
  endfunction

  // ===========================================================================
  // Write bursts of the performance window
  // ===========================================================================
  // Each write burst counts as outstanding from the cycle of its AW handshake
  // to that of its B handshake, both included, as the memory model counts it.
  // A burst still open at the end of the run counts to the end of the window.
  function automatic void burst_spans(input bit records_only, ref longint unsigned starts[$],
                                      ref longint unsigned stops[$]);
    for (int id = 0; id < $size(u_mem.b_log); id++) begin
      if (records_only && id != WID_CPL) continue;
      foreach (u_mem.b_log[id][n]) begin
        starts.push_back(u_mem.b_log[id][n].asked);
        stops.push_back(u_mem.b_log[id][n].when);
      end
      foreach (u_mem.b_queue[id][n]) begin
        starts.push_back(u_mem.b_queue[id][n].asked);
        stops.push_back('1);
      end
    end
    foreach (u_mem.aw_queue[n]) begin
      if (records_only && u_mem.aw_queue[n].id != WID_CPL) continue;
      starts.push_back(u_mem.aw_queue[n].asked);
      stops.push_back('1);
    end
  endfunction

  // Mean and peak of the bursts outstanding in the cycles from first to
  // before last. The count rises only at an AW handshake, so the peak is
  // found at the window start or at one of those.
  function automatic void outstanding(input bit records_only, input longint unsigned first,
                                      input longint unsigned last, output real mean,
                                      output int unsigned peak);
    longint unsigned starts   [$];
    longint unsigned stops    [$];
    longint unsigned busy = 0;
    longint unsigned at;
    int unsigned     count;
    burst_spans(records_only, starts, stops);
    peak = 0;
    foreach (starts[n]) begin
      longint unsigned low = starts[n] > first ? starts[n] : first;
      longint unsigned high = stops[n] < last ? stops[n] + 1 : last;
      if (high > low) busy += high - low;
    end
    mean = last > first ? real'(busy) / real'(last - first) : 0.0;
    for (int c = -1; c < starts.size(); c++) begin
      at = c < 0 ? first : starts[c];
      if (at < first || at >= last) continue;
      count = 0;
      foreach (starts[n]) count += int'(starts[n] <= at && stops[n] >= at);
      if (count > peak) peak = count;
    end
  endfunction

  // Write bursts of each client kind and records per record burst over the
  // run, bursts outstanding over the window of the rate
  function automatic void report_writes(input longint unsigned first, input longint unsigned last);
    int unsigned records = 0;
    int unsigned fewest = 0;
    int unsigned single = 0;
    int unsigned others = 0;
    int unsigned peak;
    int unsigned record_peak;
    real         mean;
    real         record_mean;
    string       line;
    int unsigned record_writes = u_mem.b_log[WID_CPL].size();
    foreach (u_mem.b_log[WID_CPL][n]) begin
      int unsigned beats = int'(u_mem.b_log[WID_CPL][n].beats);
      records += beats;
      single += int'(beats == 1);
      if (n == 0 || beats < fewest) fewest = beats;
    end
    for (int id = 0; id < $size(u_mem.wr_bursts); id++) begin
      if (id != WID_CPL && id != WID_ENC) others += u_mem.wr_bursts[id];
    end
    outstanding(1'b0, first, last, mean, peak);
    outstanding(1'b1, first, last, record_mean, record_peak);
    line = $sformatf(
        "PERF_WR %s record_bursts=%0d output_bursts=%0d other_bursts=%0d",
        test_name,
        u_mem.wr_bursts[WID_CPL],
        u_mem.wr_bursts[WID_ENC],
        others
    );
    line = {
      line,
      $sformatf(
          " records=%0d records_min=%0d records_mean=%0.2f single_record=%0d",
          records,
          fewest,
          record_writes == 0 ? 0.0 : real'(records) / real'(record_writes),
          single
      )
    };
    line = {
      line,
      $sformatf(
          " outstanding_mean=%0.2f outstanding_max=%0d record_outstanding_mean=%0.2f",
          mean,
          peak,
          record_mean
      ),
      $sformatf(" record_outstanding_max=%0d", record_peak)
    };
    $display("%s", line);
  endfunction

  // Prints the performance line and returns how it misses the limits given
  // by plusargs, empty when it meets them
  function automatic string report_perf();
    longint unsigned last_b = u_mem.last_b_cycle[WID_CPL];
    longint unsigned cycles = last_b - first_doorbell;
    longint unsigned bits = decode_bits;
    real             rate;
    real             min_rate;
    longint unsigned max_cycles;
    int unsigned     first_record;
    if (!doorbell_seen || last_b <= first_doorbell) fail("no doorbell or no completion to time");
    if ($value$plusargs("perf_from_record=%d", first_record)) begin
      steady_window(first_record, cycles, bits);
    end
    if (cycles == 0) fail("empty performance window");
    rate = real'(bits) / real'(cycles);
    $display("PERF %s cycles=%0d bits=%0d bits_per_cycle=%0.3f", test_name, cycles, bits, rate);
    report_writes(last_b - cycles, last_b);
    if ($value$plusargs("perf_min_rate=%f", min_rate) && rate < min_rate) begin
      return $sformatf("%0.3f bits per cycle, below %0.3f", rate, min_rate);
    end
    if ($value$plusargs("perf_max_cycles=%d", max_cycles) && cycles > max_cycles) begin
      return $sformatf("%0d cycles, above %0d", cycles, max_cycles);
    end
    return "";
  endfunction

endmodule
