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

  task automatic run_setup(input string path);
    int                     fd;
    string                  line;
    string                  command;
    string                  resp;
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
        u_drv.reg_write(offset[11:0], value);
      end else if (command == "WAIT") begin
        if ($sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("bad setup line '%s'", line));
        end
        wait_case(count);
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

  task automatic wait_case(input int unsigned total);
    int unsigned     count;
    longint unsigned start = cycle;
    forever begin
      u_drv.poll(count, total);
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
  // One case
  // ===========================================================================
  task automatic run(input string dir);
    int unsigned total;
    int unsigned mismatches;

    note($sformatf("case %s", dir));
    show_info({dir, "/info.txt"});
    void'(u_mem.mem.apply_hex({dir, "/mem.hex"}, 1'b0));
    load_records({dir, "/cpl.txt"}, total);

    run_setup({dir, "/setup.txt"});
    wait_case(total);
    if ($test$plusargs("perf")) u_drv.report_perf();
    u_drv.check_idle(200);

    mismatches = u_mem.mem.apply_hex({dir, "/expect.hex"}, 1'b1);
    if (mismatches != 0) fail($sformatf("%0d bytes differ from expect.hex", mismatches));
    note($sformatf("case %s: %0d records checked", dir, total));
  endtask

endmodule
