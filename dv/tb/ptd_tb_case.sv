// =============================================================================
// ptd_tb_case.sv : job driver and scoreboard for one case directory
// =============================================================================

module ptd_tb_case
  import ptd_tb_pkg::*;
(
    input logic clk
);

  localparam longint unsigned CASE_TIMEOUT = 64'd20_000_000;

  // ===========================================================================
  // Line parsing
  // ===========================================================================
  function automatic string strip_comment(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#" || line[i] == 8'd10 || line[i] == 8'd13) return line.substr(0, i - 1);
    end
    return line;
  endfunction

  function automatic bit blank(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] != " " && line[i] != "\t") return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [1:0] parse_resp(input string word, input string line);
    if (word == "SLVERR") return RESP_SLVERR;
    if (word == "DECERR") return RESP_DECERR;
    fail($sformatf("bad response in setup line '%s'", line));
    return RESP_OKAY;
  endfunction

  // Converts a continuous hex string, first byte first
  function automatic record_t parse_record(input string text);
    record_t value = '0;
    int      high;
    int      low;
    if (text.len() != 2 * CPL_BYTES) fail($sformatf("record '%s' is not 32 bytes", text));
    for (int i = 0; i < CPL_BYTES; i++) begin
      high = u_mem.mem.hex_digit(text[2*i]);
      low  = u_mem.mem.hex_digit(text[2*i+1]);
      if (high < 0 || low < 0) fail($sformatf("record '%s' is not hex", text));
      value[8*i+:8] = 8'(high * 16 + low);
    end
    return value;
  endfunction

  // ===========================================================================
  // Case files
  // ===========================================================================
  typedef struct packed {
    logic    ring;
    record_t record;
  } case_record_t;

  case_record_t case_records[$];

  task automatic load_records(input string path, output int unsigned total);
    int    fd;
    string line;
    int    ring;
    string text;
    total = 0;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) > 0) begin
      line = strip_comment(line);
      if (blank(line)) continue;
      if ($sscanf(line, "%d %s", ring, text) != 2 || ring < 0 || ring > 1) begin
        fail($sformatf("bad record line '%s'", line));
      end
      void'(u_drv.post_expected(ring, parse_record(text)));
      case_records.push_back('{ring: 1'(ring), record: parse_record(text)});
      total++;
    end
    $fclose(fd);
  endtask

  task automatic show_info(input string path);
    int    fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) $write("  info: %s", line);
    $fclose(fd);
  endtask

  // Coalescing settings given to a run replace those of its case
  function automatic logic [31:0] coalescing_value(input logic [11:0] offset,
                                                   input logic [31:0] value);
    logic [31:0] given;
    if (offset == R_COAL_COUNT && $value$plusargs("coal_count=%d", given)) return given;
    if (offset == R_COAL_TIMEOUT && $value$plusargs("coal_timeout=%d", given)) return given;
    if (offset == R_IRQ_MASK && $value$plusargs("irq_mask=%h", given)) return given;
    return value;
  endfunction

  function automatic string directory_of(input string path);
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "/") return path.substr(0, i - 1);
    end
    return ".";
  endfunction

  bit setup_to_wait = 1'b0;

  task automatic run_setup(input string path);
    int                     fd;
    string                  line;
    string                  command;
    string                  resp;
    string                  image;
    longint unsigned        low;
    longint unsigned        high;
    logic            [31:0] offset;
    logic            [31:0] value;
    int unsigned            count;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) > 0) begin
      line = strip_comment(line);
      if (blank(line)) continue;
      void'($sscanf(line, "%s", command));
      if (command == "W") begin
        if ($sscanf(line, "%s %h %h", command, offset, value) != 3) begin
          fail($sformatf("bad setup line '%s'", line));
        end
        u_drv.reg_write(offset[11:0], coalescing_value(offset[11:0], value));
      end else if (command == "WAIT") begin
        if (setup_to_wait) break;
        if ($sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("bad setup line '%s'", line));
        end
        wait_case(count);
      end else if (command == "LOAD") begin
        if ($sscanf(line, "%s %s", command, image) != 2) begin
          fail($sformatf("bad setup line '%s'", line));
        end
        void'(u_mem.mem.apply_hex({directory_of(path), "/", image}, 1'b0));
      end else if (command == "ERR_RD" || command == "ERR_WR") begin
        if ($sscanf(line, "%s %h %h %s", command, low, high, resp) != 4) begin
          fail($sformatf("bad setup line '%s'", line));
        end
        u_mem.mem.add_error_range(command == "ERR_WR", low, high, parse_resp(resp, line));
      end else begin
        fail($sformatf("unknown setup command '%s'", command));
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Completion with recovery
  // ===========================================================================
  localparam int unsigned CPL_WRITE_RECORDS = 8;

  bit check_irq = 1'b0;

  initial check_irq = $test$plusargs("check_irq");

  int unsigned forced_seen = 0;

  // Software's answer to a failed record write: remove the cause, then clear
  // CPL_ERR.VALID so the record is written again
  task automatic recover_cpl_error();
    logic            [31:0] error;
    logic            [31:0] index;
    longint unsigned        slot;
    logic            [ 1:0] resp;
    int unsigned            last;
    u_axil.read_ok(R_CPL_ERR, error);
    if (!error[0]) return;
    u_axil.read_ok(R_CPL_ERR_INDEX, index);
    if (check_irq) begin
      logic [31:0] status;
      u_axil.read_ok(R_IRQ_STATUS, status);
      if ((status & IRQ_CPL_WRITE) == 0) fail("CPL_ERR.VALID set without IRQ_STATUS.CPL_WRITE");
    end

    // The failed write starts at INDEX and can carry up to eight records,
    // never past the ring end
    slot = u_drv.record_address(index[15:0]);
    last = index[15:0] + CPL_WRITE_RECORDS;
    if (last > u_drv.cpl_size()) last = u_drv.cpl_size();
    resp = u_mem.mem.remove_error_ranges(1'b1, slot, u_drv.record_address(last));
    if (resp == RESP_OKAY && u_mem.wr_forced[WID_CPL] > forced_seen) begin
      forced_seen++;
      resp = u_mem.err_count_resp;
    end
    if (resp == RESP_OKAY) begin
      fail($sformatf("CPL_ERR %08h at index %0d without an injected error", error, index));
    end
    if (error[5:4] !== resp) begin
      fail($sformatf("CPL_ERR.RESP %0d, injected %0d", error[5:4], resp));
    end
    note($sformatf("completion write %0d failed with %s, retrying", index, resp_name(resp)));
    u_drv.reg_write(R_CPL_ERR, CPL_ERR_VALID);
  endtask

  // ===========================================================================
  // Interrupt causes at each poll
  // ===========================================================================
  // Under +check_irq every poll reads IRQ_STATUS before and after it reads the
  // new records. A COUNT or ERROR bit seen before must be explained by records
  // that arrived since the last acknowledgement, because that acknowledgement
  // was followed by a write of 1 to the bits. After the read, the records
  // still pending must have set the bits their conditions call for.
  task automatic poll_irq(output int unsigned count, input int unsigned total);
    logic        [31:0] earlier;
    logic        [31:0] later;
    logic        [31:0] prod;
    logic        [31:0] threshold;
    logic        [31:0] timeout;
    logic        [31:0] mask;
    int unsigned        acked = u_drv.cpl_cons;
    int unsigned        pending;
    bit                 error_seen = 1'b0;

    u_axil.read_ok(R_IRQ_STATUS, earlier);
    u_axil.read_ok(R_COAL_COUNT, threshold);
    u_axil.read_ok(R_COAL_TIMEOUT, timeout);
    u_axil.read_ok(R_IRQ_MASK, mask);
    u_axil.read_ok(R_CPL_PROD, prod);
    count = 0;
    while (u_drv.cpl_cons != prod[15:0] && u_drv.consumed < total) begin
      u_drv.consume_one();
      if (u_drv.last_record[8*'h04+:8] != 8'(ST_OK)) error_seen = 1'b1;
      count++;
    end
    pending = (prod[15:0] + u_drv.cpl_size() - acked) % u_drv.cpl_size();

    // Bits set since the last acknowledgement
    if ((earlier & IRQ_ERROR) != 0 && !error_seen) begin
      fail($sformatf("IRQ_STATUS.ERROR set with no error record among %0d new ones", pending));
    end
    if ((earlier & IRQ_COUNT) != 0 && (threshold[15:0] == 0 || pending < threshold[15:0])) begin
      // Verible splits this message call at its parentheses
      // verilog_format: off
      fail($sformatf("IRQ_STATUS.COUNT set with %0d records pending, COAL_COUNT %0d", pending,
                     threshold[15:0]));
      // verilog_format: on
    end
    if ((earlier & IRQ_TIMER) != 0 && timeout[23:0] == 0)
      fail("IRQ_STATUS.TIMER with COAL_TIMEOUT 0");

    // Bits the pending records call for
    u_axil.read_ok(R_IRQ_STATUS, later);
    if (error_seen && (later & IRQ_ERROR) == 0)
      fail("error record pending without IRQ_STATUS.ERROR");
    if (threshold[15:0] != 0 && pending >= threshold[15:0] && (later & IRQ_COUNT) == 0) begin
      // Verible splits this message call at its parentheses
      // verilog_format: off
      fail($sformatf("%0d records pending, COAL_COUNT %0d, without IRQ_STATUS.COUNT", pending,
                     threshold[15:0]));
      // verilog_format: on
    end
    repeat (2) @(posedge clk);
    if ((later & mask & 32'hF) != 0 && u_irq.level !== 1'b1) begin
      fail($sformatf("irq low with IRQ_STATUS %01h and IRQ_MASK %01h", later[3:0], mask[3:0]));
    end

    if (count != 0) begin
      u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
      u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT | IRQ_TIMER | IRQ_ERROR);
    end
  endtask

  task automatic wait_case(input int unsigned total);
    int unsigned     count;
    longint unsigned start = cycle;
    forever begin
      if (check_irq) poll_irq(count, total);
      else u_drv.poll(count, total);
      if (u_drv.consumed >= total) break;
      if (count == 0) recover_cpl_error();
      if (cycle - start > CASE_TIMEOUT) begin
        u_drv.show_state();
        fail($sformatf("%0d of %0d records after %0d cycles", u_drv.consumed, total, CASE_TIMEOUT));
      end
      repeat (u_drv.poll_gap) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Case set-up up to its first WAIT
  // ===========================================================================
  task automatic start_case(input string dir, output int unsigned total);
    void'(u_mem.mem.apply_hex({dir, "/mem.hex"}, 1'b0));
    load_records({dir, "/cpl.txt"}, total);
    setup_to_wait = 1'b1;
    run_setup({dir, "/setup.txt"});
    setup_to_wait = 1'b0;
  endtask

  // ===========================================================================
  // Reset point
  // ===========================================================================
  localparam longint unsigned POINT_TIMEOUT = 64'd4_000_000;
  localparam int unsigned QUIET_CYCLES = 100;

  // The length is drawn before the plusargs are read, so a run that gives
  // +reset_cycles keeps the random sequence it had without it. The spellings
  // +reset_on, +reset_count and +reset_dir name the same points.
  function automatic reset_point_t reset_point(input int unsigned shortest,
                                               input int unsigned longest);
    reset_point_t point;
    string        event_name;

    point = '{at: "rd", id: RID_DESC, beat: 1, nth: 1, delay: 0, cycles: 0};
    point.cycles = $urandom_range(longest, shortest);
    void'($value$plusargs("reset_cycles=%d", point.cycles));
    void'($value$plusargs("reset_at=%s", point.at));
    void'($value$plusargs("reset_dir=%s", point.at));
    void'($value$plusargs("reset_id=%d", point.id));
    void'($value$plusargs("reset_beat=%d", point.beat));
    void'($value$plusargs("reset_nth=%d", point.nth));
    void'($value$plusargs("reset_count=%d", point.nth));
    void'($value$plusargs("reset_delay=%d", point.delay));
    if ($value$plusargs("reset_on=%s", event_name)) begin
      if (event_name == "input") begin
        point.at = "rd_beats";
        point.id = RID_INPUT;
      end else if (event_name == "harq_wr") begin
        point.at = "wr_bursts";
        point.id = WID_HARQ;
      end else if (event_name == "hard") begin
        point.at = "wr_bursts";
        point.id = WID_HARD;
      end else begin
        fail({"unknown reset event ", event_name});
      end
    end
    if (!(point.at inside {"rd", "wr", "w_lead", "b_wait", "rd_beats", "wr_bursts", "quiet"})) begin
      fail({"no reset point ", point.at});
    end
    if (point.cycles == 0) fail("a reset of 0 cycles");
    return point;
  endfunction

  function automatic string point_text(input reset_point_t point);
    return $sformatf(
        "%s of ID %0d, beat %0d, count %0d, %0d cycles on, %0d cycles long",
        point.at,
        point.id,
        point.beat,
        point.nth,
        point.delay,
        point.cycles
    );
  endfunction

  // Waits for the point, then for its delay. It must come before software has
  // taken all total records of the case.
  task automatic wait_reset_point(input reset_point_t point, input int unsigned total);
    bit              reached = 1'b0;
    int unsigned     quiet = 0;
    longint unsigned began = cycle;

    while (!reached) begin
      @(posedge clk);
      if (point.at == "rd") begin
        reached = u_mem.r_active && u_mem.r_id == point.id && u_mem.rd_sent[point.id] == point.beat
            && u_mem.rd_bursts[point.id] >= point.nth;
      end else if (point.at == "wr") begin
        reached = u_mem.aw_queue.size() != 0 && u_mem.aw_queue[0].id == point.id &&
            u_mem.aw_beats_taken == point.beat && u_mem.wr_bursts[point.id] >= point.nth;
      end else if (point.at == "w_lead") begin
        reached = u_mem.w_started >= point.nth && u_mem.w_started > u_mem.aw_accepted;
      end else if (point.at == "b_wait") begin
        reached = u_mem.b_queue[point.id].size() != 0 && u_mem.wr_bursts[point.id] >= point.nth;
      end else if (point.at == "rd_beats") begin
        reached = u_mem.rd_beats[point.id] >= point.nth;
      end else if (point.at == "wr_bursts") begin
        reached = u_mem.wr_bursts[point.id] >= point.nth;
      end else begin
        quiet   = u_mem.rd_beats[RID_INPUT] != 0 && u_mem.idle() ? quiet + 1 : 0;
        reached = quiet == QUIET_CYCLES;
      end
      if (!reached && (u_drv.consumed >= total || cycle - began > POINT_TIMEOUT)) begin
        fail({"reset point never came: ", point_text(point)});
      end
    end
    repeat (point.delay) @(posedge clk);

    // A decode timed from a quiet bus must still be in its half-iterations
    if (point.at == "quiet") begin
      if (u_mem.wr_bursts[WID_HARD] != 0 || u_mem.b_count[WID_CPL] != 0) begin
        fail("the decode reached its output before the reset");
      end
    end
    note({"reset at ", point_text(point)});
    note($sformatf(
         "%0d reads and %0d writes outstanding, %0d records taken, %0d record writes done",
         u_mem.rd_outstanding,
         u_mem.wr_outstanding,
         u_drv.consumed,
         u_mem.b_count[WID_CPL]
         ));
    note($sformatf(
         "%0d hard-decision and %0d HARQ bursts done, irq %0d",
         u_mem.wr_bursts[WID_HARD],
         u_mem.wr_bursts[WID_HARQ],
         u_irq.level
         ));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Returns in the last cycle of reset, so an access can be presented in the
  // first cycle after it. The memory model is checked idle one cycle later,
  // because with a reset of one cycle it may not yet have dropped its bursts
  // when this task returns.
  task automatic reset_block(input int unsigned cycles);
    int unsigned ready_cycles = 0;

    // Section 2.2 leaves the AXI4 ready outputs free in reset, so they are
    // only counted
    fork
      ptd_tb_top.apply_reset(cycles);
      repeat (cycles) begin
        @(posedge clk);
        if (ptd_tb_top.m_axi_req.rready || ptd_tb_top.m_axi_req.bready) ready_cycles++;
      end
    join
    note($sformatf("AXI4 RREADY or BREADY high in %0d of %0d reset cycles", ready_cycles, cycles));
    u_mem.mem.clear_error_ranges();
    u_drv.reset_view();
    fork
      begin
        @(posedge clk);
        if (!u_mem.idle()) fail("AXI4 traffic left after reset");
      end
    join_none
  endtask

  // ===========================================================================
  // Reset during an earlier case
  // ===========================================================================
  // +reset_case=DIR submits every job of DIR and resets the block at the
  // reset point. The case of +case then runs on the block and memory as the
  // reset left them, so nothing of DIR may show in its results.
  task automatic run_abandoned(input string dir);
    reset_point_t        point;
    int unsigned         total;
    logic         [31:0] status;

    point = reset_point(8, 16);
    note($sformatf("case %s, reset at %s", dir, point_text(point)));
    start_case(dir, total);
    wait_reset_point(point, total);

    // The reset must land while jobs of the case are still in the block
    u_axil.read_ok(R_STATUS, status);
    if ((status & STATUS_BUSY) == 0) fail("the block was idle at the reset");
    reset_block(point.cycles);
    u_axil.aborted = 1'b0;
  endtask

  // ===========================================================================
  // One case
  // ===========================================================================
  task automatic run(input string dir);
    int unsigned total;
    int unsigned mismatches;
    string       abandoned;
    string       perf_miss = "";

    if ($value$plusargs("reset_case=%s", abandoned)) run_abandoned(abandoned);
    note($sformatf("case %s", dir));
    show_info({dir, "/info.txt"});
    void'(u_mem.mem.apply_hex({dir, "/mem.hex"}, 1'b0));
    case_records.delete();
    load_records({dir, "/cpl.txt"}, total);

    run_setup({dir, "/setup.txt"});
    wait_case(total);
    if ($test$plusargs("perf")) perf_miss = u_drv.report_perf();
    u_drv.check_idle(200);

    // Descriptors of a case stay in their slots, so each record finds its own
    if ($test$plusargs("check_job_xfers")) begin
      foreach (case_records[n]) begin
        u_tests.register_job(
            int'(case_records[n].ring), u_mem.mem.read_desc(
            u_drv.slot_address(int'(case_records[n].ring), int'(case_records[n].record[8*'h08+:16]))
            ), case_records[n].record);
      end
    end

    mismatches = u_mem.mem.apply_hex({dir, "/expect.hex"}, 1'b1);
    if (mismatches != 0) fail($sformatf("%0d bytes differ from expect.hex", mismatches));
    note($sformatf("case %s: %0d records checked", dir, total));

    // A missed rate fails the run only after its data has been checked
    if (perf_miss != "") fail(perf_miss);
  endtask

endmodule
