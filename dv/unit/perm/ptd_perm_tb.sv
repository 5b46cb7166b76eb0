// =============================================================================
// ptd_perm_tb.sv : permutation network and extrinsic store testbench
// =============================================================================

module ptd_perm_tb #(
    parameter bit SOFT_OUT_EN = 1'b1
);
  import ptd_pkg::*;
  import ptd_qpp_tb_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int STALL_LIMIT = 20000;
  localparam int HD_WORDS = K_MAX / 64;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #CLOCK_HALF clk = ~clk;

  ptd_half_if half ();
  ptd_addr_if addr ();
  ptd_ext_rd_if ext_rd ();
  ptd_ext_wr_if ext_wr ();
  ptd_bank_if banks ();
  ptd_hd_rd_if crc_rd ();
  ptd_hd_rd_if out_rd ();
  ptd_soft_rd_if soft_rd ();

  ptd_perm_net u_perm_net (
      .clk   (clk),
      .rst_n (rst_n),
      .half  (half.unit),
      .addr  (addr.dst),
      .ext_rd(ext_rd.src),
      .ext_wr(ext_wr.dst),
      .banks (banks.perm)
  );

  ptd_ext_store #(
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_ext_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .banks  (banks.store),
      .crc_rd (crc_rd.store),
      .out_rd (out_rd.store),
      .soft_rd(soft_rd.store)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  typedef struct {
    int k;
    int windows;
    bit table_mode;
    int order[$];
  } job_spec_t;

  typedef struct {
    bit   active;
    int   set;
    int   k;
    logic hd[$];
    byte  soft_value[$];
  } readout_t;

  int          errors = 0;
  longint      cycle = 0;
  longint      last_progress = 0;
  int unsigned seed = 1;
  string       test_name = "qpp";
  longint      beats_checked = 0;
  longint      writes_checked = 0;
  int          halves_run = 0;
  int          readouts_checked = 0;

  int          addr_gap_percent = 10;
  int          rd_ready_percent = 80;
  int          wr_valid_percent = 70;

  ext_entry_t  store_model           [K_MAX];
  logic        hd_model              [    2] [K_MAX];
  byte         soft_model            [    2] [K_MAX];
  int          write_count           [K_MAX];
  int          write_set;
  int          last_write;

  job_spec_t   job;
  int          order                 [    $];
  int          half_beats;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("FAIL [%0d] %s", cycle, message);
  endtask

  function automatic job_spec_t qpp_spec(input int k, input int windows);
    job_spec_t spec;
    int        f1;
    int        f2;
    spec.k          = k;
    spec.windows    = windows;
    spec.table_mode = 1'b0;
    draw_qpp(k, f1, f2);
    for (int j = 0; j < k; j++) spec.order.push_back(qpp(k, f1, f2, j));
    return spec;
  endfunction

  function automatic job_spec_t table_spec(input int k, input int windows, input bit one_bank);
    job_spec_t spec;
    int        steps;
    int        by_bank[2][$];
    spec.k          = k;
    spec.windows    = windows;
    spec.table_mode = 1'b1;
    for (int j = 0; j < k; j++) spec.order.push_back(j);
    spec.order.shuffle();
    if (!one_bank) return spec;

    // Every window of a beat takes the next address of the lowest bank with
    // addresses left, so all eight windows aim at one bank
    steps = k / windows;
    for (int bank = 0; bank < 8; bank++) begin
      for (int a = 0; a < k; a++) begin
        if (subbank_of(a, k, windows) / 2 == bank) by_bank[a%2].push_back(a);
      end
    end
    for (int t = 0; t < steps / 2; t++) begin
      for (int w = 0; w < windows; w++) begin
        spec.order[w*steps+2*t]   = by_bank[0].pop_front();
        spec.order[w*steps+2*t+1] = by_bank[1].pop_front();
      end
    end
    return spec;
  endfunction

  // ===========================================================================
  // Idle drive
  // ===========================================================================
  initial begin
    half.job_switch  = 1'b0;
    half.half_start  = 1'b0;
    half.half_index  = '0;
    half.constituent = 1'b0;
    half.hd_set      = 1'b0;
    half.agu_ready   = 1'b0;
    addr.valid       = 1'b0;
    addr.lane_en     = '0;
    addr.addr        = '0;
    addr.last        = 1'b0;
    ext_rd.ready     = 1'b0;
    ext_wr.valid     = '0;
    ext_wr.addr      = '0;
    ext_wr.entry     = '0;
    ext_wr.soft_llr  = '0;
    crc_rd.re        = 1'b0;
    crc_rd.set       = 1'b0;
    crc_rd.word      = '0;
    out_rd.re        = 1'b0;
    out_rd.set       = 1'b0;
    out_rd.word      = '0;
    soft_rd.start    = 1'b0;
    soft_rd.set      = 1'b0;
    soft_rd.ready    = 1'b0;
  end

  // ===========================================================================
  // Job switch with the geometry on the idle address bus
  // ===========================================================================
  task automatic switch_job(input job_spec_t spec);
    int first[8];
    job = spec;
    for (int b = 0; b < 8; b++) first[b] = spec.k / 2;
    for (int pair = spec.k / 2 - 1; pair >= 0; pair--) begin
      int bank;
      bank = subbank_of(2 * pair, spec.k, spec.windows) / 2;
      for (int b = 0; b <= bank; b++) if (first[b] > pair) first[b] = pair;
    end
    @(negedge clk);
    half.job_switch      = 1'b1;
    addr.valid           = 1'b0;
    addr.addr            = '0;
    addr.lane_en         = '0;
    addr.geom_k          = K_W'(spec.k);
    addr.geom_table      = spec.table_mode;
    addr.geom_bank_start = '0;
    for (int b = 1; b < 8; b++) addr.geom_bank_start[b] = (K_W - 1)'(first[b]);
    @(negedge clk);
    half.job_switch = 1'b0;
    addr.addr       = '0;
    addr.lane_en    = '0;
  endtask

  // ===========================================================================
  // Address stream, as the AGU gives it
  // ===========================================================================
  task automatic stream_addresses();
    int steps;
    steps = job.k / job.windows;
    for (int t = 0; t < half_beats; t++) begin
      while ($urandom % 100 < addr_gap_percent) begin
        addr.valid = 1'b0;
        @(negedge clk);
      end
      addr.valid = 1'b1;
      addr.last  = t == half_beats - 1;
      for (int w = 0; w < 8; w++) begin
        for (int parity = 0; parity < 2; parity++) begin
          addr.lane_en[2*w+parity] = w < job.windows;
          addr.addr[2*w+parity] = (w < job.windows) ?
              K_W'(order[w*steps+2*t+parity]) : K_W'($urandom);
        end
      end
      #1;
      while (!addr.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    addr.valid   = 1'b0;
    addr.lane_en = '0;
    addr.addr    = '0;
  endtask

  // ===========================================================================
  // Engine side: check reads, queue the writes per lane
  // ===========================================================================
  typedef struct {
    int         a;
    ext_entry_t entry;
    byte        soft_value;
  } write_t;

  write_t lane_queue[LANES][$];

  task automatic consume_reads(input bit check_entries, input int beats);
    int steps;
    steps = job.k / job.windows;
    for (int t = 0; t < beats;) begin
      ext_rd.ready = ($urandom % 100) < rd_ready_percent;
      #1;
      if (ext_rd.valid && ext_rd.ready) begin
        for (int lane = 0; lane < 2 * job.windows; lane++) begin
          int     a;
          write_t write;
          a = order[(lane/2)*steps+2*t+lane%2];
          if (int'(ext_rd.addr[lane]) != a) begin
            fail($sformatf(
                 "beat %0d lane %0d address %0d, expected %0d", t, lane, ext_rd.addr[lane], a));
          end
          if (check_entries && ext_rd.entry[lane] !== store_model[a]) begin
            fail($sformatf(
                 "K %0d beat %0d lane %0d address %0d: entry %h, expected %h",
                 job.k,
                 t,
                 lane,
                 a,
                 ext_rd.entry[lane],
                 store_model[a]
                 ));
          end
          write.a          = a;
          write.entry      = ext_entry_t'($urandom);
          write.soft_value = byte'($urandom);
          lane_queue[lane].push_back(write);
        end
        beats_checked++;
        last_progress = cycle;
        t++;
      end
      @(negedge clk);
    end
    ext_rd.ready = 1'b0;
  endtask

  // The engines of the array run in lock step, so in QPP mode all lanes write
  // one beat together; table jobs also get lanes that write independently.
  task automatic drive_writes();
    int left;
    bit together;
    left = job.k;
    while (left > 0) begin
      together = ($urandom % 100) < wr_valid_percent;
      for (int lane = 0; lane < LANES; lane++) begin
        ext_wr.valid[lane] = lane_queue[lane].size() != 0 &&
            (job.table_mode ? ($urandom % 100) < wr_valid_percent : together);
        if (ext_wr.valid[lane]) begin
          ext_wr.addr[lane]     = K_W'(lane_queue[lane][0].a);
          ext_wr.entry[lane]    = lane_queue[lane][0].entry;
          ext_wr.soft_llr[lane] = lane_queue[lane][0].soft_value;
        end else begin
          ext_wr.addr[lane]     = K_W'($urandom);
          ext_wr.entry[lane]    = ext_entry_t'($urandom);
          ext_wr.soft_llr[lane] = SOFT_W'($urandom);
        end
      end
      #1;
      if (ext_wr.ready) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (ext_wr.valid[lane]) begin
            write_t write;
            write                          = lane_queue[lane].pop_front();
            store_model[write.a]           = write.entry;
            hd_model[write_set][write.a]   = write.entry.hd;
            soft_model[write_set][write.a] = write.soft_value;
            left--;
          end
        end
      end
      @(negedge clk);
    end
    ext_wr.valid = '0;
  endtask

  // Each sub-bank write must sit where the bank map puts its address
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < EXT_SUBBANKS; s++) begin
        if (banks.wr_en[s]) begin
          int a;
          a = 2 * int'(banks.wr_pair[s]) + s % 2;
          if (a >= job.k) begin
            fail($sformatf("write to address %0d beyond K", a));
          end else begin
            if (subbank_of(
                    a, job.k, job.windows
                ) != s || row_of(
                    a, job.k, job.windows
                ) != int'(banks.wr_row[s])) begin
              fail($sformatf("address %0d written at sub-bank %0d row %0d", a, s, banks.wr_row[s]));
            end
            write_count[a]++;
            writes_checked++;
            last_write = a;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output-set reads
  // ===========================================================================
  // A first word given is read at once, and the data must hold between reads
  task automatic read_hd_words(input readout_t readout, input bit use_out_port,
                               input int first_word);
    int          words     [$];
    int          pending;
    bit          first;
    bit          have_held;
    logic [63:0] held;
    for (int n = 0; n < (readout.k + 63) / 64; n++) words.push_back(n);
    if (use_out_port) words.shuffle();
    first = first_word >= 0;
    if (first) begin
      words = words.find(item) with (item != first_word);
      words.push_front(first_word);
    end
    pending   = -1;
    have_held = 1'b0;
    held      = '0;
    while (words.size() != 0 || pending >= 0) begin
      logic [63:0] data;
      logic        re;
      re    = words.size() != 0 && (first || $urandom % 4 != 0);
      first = 1'b0;
      if (use_out_port) begin
        data        = out_rd.data;
        out_rd.re   = re;
        out_rd.set  = readout.set[0];
        out_rd.word = re ? 7'(words[0]) : 7'($urandom);
      end else begin
        data        = crc_rd.data;
        crc_rd.re   = re;
        crc_rd.set  = readout.set[0];
        crc_rd.word = re ? 7'(words[0]) : 7'($urandom);
      end
      if (pending >= 0) begin
        for (int i = 0; i < 64; i++) begin
          int a;
          a = 64 * pending + i;
          if (a < readout.k && data[i] !== readout.hd[a]) begin
            fail($sformatf(
                 "set %0d decision %0d: %b, expected %b", readout.set, a, data[i], readout.hd[a]));
          end
        end
        held      = data;
        have_held = 1'b1;
      end else if (have_held && data !== held) begin
        fail($sformatf("set %0d word changed without a read", readout.set));
      end
      pending = re ? words.pop_front() : -1;
      @(negedge clk);
    end
    if (use_out_port) out_rd.re = 1'b0;
    else crc_rd.re = 1'b0;
  endtask

  task automatic read_soft(input readout_t readout);
    int beats;
    int beat;
    beats = (readout.k + 31) / 32;
    beat = 0;
    soft_rd.start = 1'b1;
    soft_rd.set = readout.set[0];
    @(negedge clk);
    soft_rd.start = 1'b0;
    while (beat < beats) begin
      soft_rd.ready = ($urandom % 100) < 75;
      #1;
      if (soft_rd.valid && soft_rd.ready) begin
        for (int i = 0; i < 32; i++) begin
          int a;
          a = 32 * beat + i;
          if (a < readout.k && soft_rd.data[8*i+:8] !== readout.soft_value[a]) begin
            fail($sformatf(
                 "set %0d soft %0d: %0d, expected %0d",
                 readout.set,
                 a,
                 soft_rd.data[8*i+:8],
                 readout.soft_value[a]
                 ));
          end
        end
        if (soft_rd.last != (beat == beats - 1)) fail($sformatf("soft last on beat %0d", beat));
        beat++;
      end
      @(negedge clk);
      if (beat > 0 && beat < beats && !soft_rd.busy) fail("soft stream ended early");
    end
    soft_rd.ready = 1'b0;
    #1;
    if (soft_rd.busy) fail("soft stream still busy after its last beat");
  endtask

  task automatic check_readout(input readout_t readout);
    if (!readout.active) return;
    fork
      read_hd_words(readout, 1'b0, -1);
      read_hd_words(readout, 1'b1, -1);
      if (SOFT_OUT_EN) read_soft(readout);
    join
    readouts_checked++;
  endtask

  function automatic readout_t snapshot(input int set);
    readout_t readout;
    readout.active = 1'b1;
    readout.set    = set;
    readout.k      = job.k;
    for (int a = 0; a < job.k; a++) begin
      readout.hd.push_back(hd_model[set][a]);
      readout.soft_value.push_back(soft_model[set][a]);
    end
    return readout;
  endfunction

  // ===========================================================================
  // One half-iteration, with a readout of the other set alongside
  // ===========================================================================
  task automatic start_half(input int h, output longint start);
    write_set  = h % 2;
    half_beats = job.k / job.windows / 2;
    if (h % 2 == 0) begin
      order.delete();
      for (int j = 0; j < job.k; j++) order.push_back(j);
    end else begin
      order = job.order;
    end
    for (int a = 0; a < job.k; a++) write_count[a] = 0;

    @(negedge clk);
    half.half_start  = 1'b1;
    half.half_index  = HALF_W'(h);
    half.constituent = h[0];
    half.hd_set      = h[0];
    start            = cycle;
    @(negedge clk);
    half.half_start = 1'b0;
  endtask

  task automatic run_half(input int h, input readout_t readout, output int cycles);
    longint   start;
    readout_t written;
    start_half(h, start);
    fork
      stream_addresses();
      consume_reads(h > 0, half_beats);
      drive_writes();
      check_readout(readout);
    join
    while (!ext_wr.idle) @(negedge clk);
    cycles  = int'(cycle - start);

    // Decisions read in the cycle the last of them lands
    written = snapshot(write_set);
    fork
      read_hd_words(written, 1'b0, last_write / 64);
      read_hd_words(written, 1'b1, last_write / 64);
    join

    for (int a = 0; a < job.k; a++) begin
      if (write_count[a] != 1) fail($sformatf("address %0d written %0d times", a, write_count[a]));
    end
    halves_run++;
    last_progress = cycle;
  endtask

  // A half-iteration left after a few beats, with the rest of its read stream
  // issued and held back by ready. Its writes are dropped with it.
  task automatic abandon_half(input int h, input int beats);
    longint start;
    start_half(h, start);
    fork
      stream_addresses();
    join_none
    consume_reads(h > 0, beats);
    repeat (rand_range(8, 16)) @(negedge clk);
    disable fork;
    addr.valid   = 1'b0;
    addr.lane_en = '0;
    for (int lane = 0; lane < LANES; lane++) lane_queue[lane].delete();
    if (!ext_rd.valid) begin
      fail($sformatf("no read beat held after %0d of %0d beats", beats, half_beats));
    end
    last_progress = cycle;
  endtask

  // Halves of one job; the last set is read out while the next job starts
  task automatic run_job(input job_spec_t spec, input int halves, inout readout_t carry);
    readout_t none;
    int       cycles;
    none.active = 1'b0;
    switch_job(spec);
    if (carry.active && carry.set == 0) begin
      check_readout(carry);
      carry.active = 1'b0;
    end
    for (int h = 0; h < halves; h++) begin
      run_half(h, (h == 0) ? carry : snapshot((h - 1) % 2), cycles);
    end
    carry = snapshot((halves - 1) % 2);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_mixed(input bit tables);
    readout_t carry;
    int       special[$] = '{40, 48, 6144, 6136, 6128, 1008, 3080, 104};
    carry.active = 1'b0;
    for (int n = 0; n < 24; n++) begin
      int        k;
      int        windows;
      job_spec_t spec;
      k       = (n < special.size()) ? special[n] : 8 * rand_range(5, 768);
      windows = legal_windows(k);
      if (!tables) spec = qpp_spec(k, windows);
      else if ($urandom % 3 == 0) spec = table_spec(k, windows, 1'b1);
      else spec = table_spec(k, windows, 1'b0);
      run_job(spec, rand_range(2, 4), carry);
    end
    run_job(qpp_spec(40, 4), 1, carry);
    check_readout(carry);
  endtask

  // Full rate in QPP mode, and the all-in-one-bank worst case
  task automatic test_rate();
    readout_t none;
    int       cycles;
    int       beats;
    none.active      = 1'b0;
    addr_gap_percent = 0;
    rd_ready_percent = 100;
    wr_valid_percent = 100;

    switch_job(qpp_spec(6144, 8));
    beats = 6144 / 16;
    for (int h = 0; h < 2; h++) begin
      run_half(h, none, cycles);
      $display("QPP K 6144 M 8 half %0d: %0d beats in %0d cycles", h, beats, cycles);
      if (cycles > beats + 16) fail("QPP half-iteration slower than one beat per cycle");
    end

    switch_job(table_spec(6144, 8, 1'b1));
    for (int h = 0; h < 2; h++) begin
      run_half(h, none, cycles);
      $display("one-bank table K 6144 M 8 half %0d: %0d beats in %0d cycles", h, beats, cycles);
      if (cycles > 16 * beats + 16) fail("table half-iteration slower than 16 cycles per beat");
    end
  endtask

  // Reset in the middle of a half-iteration, then a clean job
  task automatic test_reset();
    readout_t none;
    readout_t carry;
    none.active  = 1'b0;
    carry.active = 1'b0;
    switch_job(table_spec(2048, 4, 1'b1));
    fork
      begin
        int cycles;
        run_half(0, none, cycles);
      end
      begin
        repeat (rand_range(30, 120)) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    addr.valid = 1'b0;
    ext_rd.ready = 1'b0;
    ext_wr.valid = '0;
    for (int lane = 0; lane < LANES; lane++) lane_queue[lane].delete();
    repeat (3) @(negedge clk);
    if (ext_rd.valid || !ext_wr.ready || soft_rd.busy) fail("state left over after reset");
    rst_n = 1'b1;
    run_job(qpp_spec(1024, 2), 3, carry);
    run_job(table_spec(200, 1, 1'b0), 2, carry);
    check_readout(carry);
  endtask

  // Half-iterations and jobs that start while beats of an abandoned one are
  // still held, which must be dropped
  task automatic test_flush();
    readout_t none;
    none.active = 1'b0;
    for (int n = 0; n < 12; n++) begin
      int        k;
      int        windows;
      int        cycles;
      job_spec_t spec;
      k       = 8 * rand_range(5, 768);
      windows = legal_windows(k);
      spec    = (n % 2 == 0) ? qpp_spec(k, windows) : table_spec(k, windows, 1'b1);
      switch_job(spec);
      run_half(0, none, cycles);
      abandon_half(1, rand_range(0, k / windows / 2 - 2));
      if (n % 3 == 2) begin
        switch_job(spec);
        #1;
        if (ext_rd.valid) fail("read beat left over after the job switch");
        run_half(0, none, cycles);
      end
      run_half(1, none, cycles);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "qpp";
    process::self().srandom(seed);
    $display("perm test %s seed %0d", test_name, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "qpp":   test_mixed(1'b0);
      "table": test_mixed(1'b1);
      "rate":  test_rate();
      "reset": test_reset();
      "flush": test_flush();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(negedge clk);

    $display("halves %0d, read beats %0d, writes %0d, readouts %0d", halves_run, beats_checked,
             writes_checked, readouts_checked);
    if (errors == 0 && halves_run > 0) $display("PASS perm %s", test_name);
    else $display("FAIL perm %s: %0d errors", test_name, errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > longint'(STALL_LIMIT)) begin
      $display("FAIL perm %s: no progress for %0d cycles", test_name, STALL_LIMIT);
      $finish;
    end
  end

endmodule
