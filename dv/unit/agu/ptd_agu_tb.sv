// =============================================================================
// ptd_agu_tb.sv : AGU unit testbench
// =============================================================================

module ptd_agu_tb;
  import ptd_pkg::*;
  import ptd_qpp_tb_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int PREP_LIMIT = 100;
  localparam int STALL_LIMIT = 20000;
  localparam int TABLE_BASE = 'h1_0000;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic wb_note = 1'b0;

  always #CLOCK_HALF clk = ~clk;

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_job_if loaded ();
  ptd_dma_rd_if table_rd ();
  ptd_half_if half ();
  ptd_addr_if addr ();

  ptd_agu #(
      .TABLE_EN(1'b1)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job_in  (job_in.dst),
      .job_out (job_out.src),
      .loaded  (loaded.mon),
      .table_rd(table_rd.client),
      .half    (half.agu),
      .addr    (addr.src),
      .wb_note (wb_note)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  typedef struct {
    job_t job;
    int   halves;
  } token_t;

  int                errors = 0;
  longint            cycle = 0;
  longint            last_progress = 0;
  int unsigned       seed = 1;
  string             test_name = "sweep";
  int                prep_worst = 0;
  int                jobs_checked = 0;
  longint            beats_checked = 0;
  int                table_count = 0;

  token_t            sent                [$];
  int                tables              [int] [$];
  int                table_fail_beat     [int];
  logic        [1:0] table_fail_resp     [int];
  longint            accept_times        [$];
  longint            last_switch = 0;
  logic              ready_seen = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("FAIL [%0d] %s", cycle, message);
  endtask

  function automatic job_t base_job(input int k, input int windows);
    job_t job;
    job            = '0;
    job.ring       = RING_DEC;
    job.ring_index = ring_idx_t'($urandom);
    job.tag        = $urandom;
    job.op         = OP_DECODE;
    job.k          = k_t'(k);
    job.windows    = WIN_COUNT_W'(windows);
    job.memory     = 2'd3;
    job.poly_fb    = 4'hB;
    job.poly_ff    = 4'hD;
    job.e          = E_W'(3 * k);
    job.in_addr    = addr_t'({$urandom, $urandom});
    job.out_addr   = addr_t'({$urandom, $urandom});
    job.half_limit = 6'd8;
    job.status     = ST_OK;
    return job;
  endfunction

  function automatic job_t qpp_job(input int k, input int windows);
    job_t job;
    int   f1;
    int   f2;
    job = base_job(k, windows);
    draw_qpp(k, f1, f2);
    job.ilv_mode = ILV_QPP;
    job.f1       = k_t'(f1);
    job.f2       = k_t'(f2);
    return job;
  endfunction

  // Kinds: 0 good, 1 repeated entry, 2 entry of K or more, 3 read error,
  // 4 entry equal to K, 5 bad entry in a beat before a read error
  function automatic job_t table_job(input int k, input int windows, input int kind);
    job_t job;
    int   id;
    int   perm  [$];
    int   beats;
    int   bad;
    job = base_job(k, windows);
    table_count++;
    id             = table_count;
    job.ilv_mode   = ILV_TABLE;
    job.f1         = k_t'($urandom);
    job.f2         = k_t'($urandom);
    job.table_addr = addr_t'(TABLE_BASE * id);
    for (int j = 0; j < k; j++) perm.push_back(j);
    perm.shuffle();
    if (kind == 1) perm[rand_range(0, k-1)] = perm[rand_range(0, k-1)];
    if (kind == 1 && perm.unique().size() == k) perm[0] = perm[k-1];
    if (kind == 2) perm[rand_range(0, k-1)] = rand_range(k, 65535);
    if (kind == 4) begin
      bad       = ($urandom % 2 == 0) ? k - 1 : rand_range(0, k - 1);
      perm[bad] = k;
    end
    tables[int'(job.table_addr)] = perm;
    beats = (2 * k + 31) / 32;
    if (kind == 3) begin
      table_fail_beat[int'(job.table_addr)] = rand_range(0, beats - 1);
      table_fail_resp[int'(job.table_addr)] = ($urandom % 2 == 0) ? RESP_SLVERR : RESP_DECERR;
    end

    // The failing beat comes after the bad entry, so the table was partly seen
    if (kind == 5) begin
      table_fail_beat[int'(job.table_addr)] = rand_range(1, beats - 1);
      table_fail_resp[int'(job.table_addr)] = ($urandom % 2 == 0) ? RESP_SLVERR : RESP_DECERR;
      bad = rand_range(0, 16 * table_fail_beat[int'(job.table_addr)] - 1);
      if ($urandom % 2 == 0) perm[bad] = k;
      else perm[bad] = perm[bad+1];
      tables[int'(job.table_addr)] = perm;
    end
    return job;
  endfunction

  // Aim every window of every beat at one bank: entry j of window w, pair t
  // becomes an address in bank 0 whenever the table still allows it.
  function automatic job_t one_bank_job(input int k, input int windows);
    job_t job;
    int perm[$];
    int steps;
    int free_even[$];
    int free_odd[$];
    job   = table_job(k, windows, 0);
    steps = k / windows;
    perm  = tables[int'(job.table_addr)];
    for (int a = 0; a < k; a++) begin
      if (subbank_of(a, k, windows) / 2 == 0) begin
        if (a % 2 == 0) free_even.push_back(a);
        else free_odd.push_back(a);
      end
    end
    for (int a = 0; a < k; a++) begin
      if (subbank_of(a, k, windows) / 2 != 0) begin
        if (a % 2 == 0) free_even.push_back(a);
        else free_odd.push_back(a);
      end
    end
    for (int t = 0; t < steps / 2; t++) begin
      for (int w = 0; w < windows; w++) begin
        perm[w*steps+2*t]   = free_even.pop_front();
        perm[w*steps+2*t+1] = free_odd.pop_front();
      end
    end
    tables[int'(job.table_addr)] = perm;
    return job;
  endfunction

  function automatic job_t expected_out(input job_t job);
    job_t result;
    int perm[$];
    int seen[int];
    result            = job;
    result.setup_held = 1'b0;
    if (job.status != ST_OK) return result;
    if (job.ilv_mode != ILV_TABLE) begin
      result.setup_held = 1'b1;
      return result;
    end
    perm = tables[int'(job.table_addr)];
    if (table_fail_beat.exists(int'(job.table_addr))) begin
      result.status    = ST_DMA_ERR;
      result.err_field = {2'b00, table_fail_resp[int'(job.table_addr)], XFER_TABLE};
      return result;
    end
    foreach (perm[j]) begin
      if (perm[j] >= int'(job.k) || seen.exists(perm[j])) begin
        result.status = ST_BAD_TABLE;
        return result;
      end
      seen[perm[j]] = 1;
    end
    result.setup_held = 1'b1;
    return result;
  endfunction

  // ===========================================================================
  // Job source
  // ===========================================================================
  initial begin
    job_in.valid = 1'b0;
    job_in.job   = '0;
  end

  task automatic send(input job_t job, input int halves);
    token_t token;
    token.job    = job;
    token.halves = halves;
    sent.push_back(token);
    @(negedge clk);
    job_in.valid = 1'b1;
    job_in.job   = job;
    #1;
    while (!job_in.ready) begin
      @(negedge clk);
      #1;
    end
    if (expected_out(job).status == ST_OK) begin
      accept_times.push_back((job.ilv_mode == ILV_QPP) ? cycle : -1);
    end
    @(negedge clk);
    job_in.valid = 1'b0;
    job_in.job   = '0;
    repeat ($urandom % 3) @(negedge clk);
  endtask

  // ===========================================================================
  // Table reads from memory
  // ===========================================================================
  initial begin
    table_rd.req_ready  = 1'b0;
    table_rd.data_valid = 1'b0;
    table_rd.data       = '0;
    table_rd.data_bytes = '0;
    table_rd.data_last  = 1'b0;
    table_rd.data_err   = 1'b0;
    table_rd.data_resp  = RESP_OKAY;
  end

  task automatic serve_table();
    int base;
    int bytes;
    int beats;
    int perm  [$];
    base  = int'(table_rd.req_addr);
    bytes = int'(table_rd.req_len);
    beats = (bytes + 31) / 32;
    if (!tables.exists(base)) begin
      fail($sformatf("table read of unknown address %0h", base));
      return;
    end
    perm = tables[base];
    if (bytes != 2 * perm.size()) fail($sformatf("table length %0d for K %0d", bytes, perm.size()));
    repeat (rand_range(2, 40)) @(negedge clk);
    for (int beat = 0; beat < beats; beat++) begin
      logic failing;
      failing = table_fail_beat.exists(base) && table_fail_beat[base] == beat;
      table_rd.data_valid = 1'b1;
      table_rd.data = '0;
      table_rd.data_err = failing;
      table_rd.data_resp = failing ? table_fail_resp[base] : RESP_OKAY;
      table_rd.data_last = failing || beat == beats - 1;
      table_rd.data_bytes = failing ? '0 : (BEAT_OFS_W + 1)'((beat == beats - 1) ?
                                                            bytes - 32 * beat : 32);
      // Lanes past the last entry and the lanes of a failed beat carry no
      // valid bytes, so they get values that would be bad or repeated entries
      for (int i = 0; i < 16; i++) begin
        if (16 * beat + i < perm.size() && !failing) table_rd.data[16*i+:16] = 16'(perm[16*beat+i]);
        else if (i % 2 == 0) table_rd.data[16*i+:16] = 16'(perm[(16*beat+i)%perm.size()]);
        else table_rd.data[16*i+:16] = 16'(perm.size() + i);
      end
      #1;
      while (!table_rd.data_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      table_rd.data_valid = 1'b0;
      if (failing) break;
      if ($urandom % 4 == 0) repeat (rand_range(1, 3)) @(negedge clk);
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      table_rd.req_ready = ($urandom % 3) == 0;
      #1;
      if (table_rd.req_valid && table_rd.req_ready) begin
        @(negedge clk);
        table_rd.req_ready = 1'b0;
        serve_table();
      end
    end
  end

  // ===========================================================================
  // Write-backs of tokens passed on by the load stage
  // ===========================================================================
  logic   wb_running = 1'b0;
  logic   wb_source_on = 1'b0;
  logic   req_waiting = 1'b0;
  longint note_cycle = -10;
  int     wb_count = 0;
  int     table_held = 0;

  initial begin
    loaded.valid = 1'b0;
    loaded.ready = 1'b0;
    loaded.job   = '0;
  end

  // Tokens that left with their write-back done come between, and must not
  // hold a table read
  task automatic pass_token(input harq_state_e state);
    @(negedge clk);
    loaded.valid          = 1'b1;
    loaded.ready          = 1'b1;
    loaded.job            = '0;
    loaded.job.harq_state = state;
    @(negedge clk);
    loaded.valid = 1'b0;
    loaded.ready = 1'b0;
  endtask

  task automatic wb_source();
    while (wb_source_on) begin
      repeat (rand_range(0, 150)) @(negedge clk);
      if ($urandom % 3 == 0) pass_token(($urandom % 2 == 0) ? HARQ_UPDATED : HARQ_UNCHANGED);
      pass_token(HARQ_PENDING);
      wb_count++;
      repeat (rand_range(20, 900)) @(negedge clk);
      wb_note = 1'b1;
      @(negedge clk);
      wb_note = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_running  <= 1'b0;
      req_waiting <= 1'b0;
    end else begin
      if (table_rd.req_valid && !req_waiting) begin
        if (wb_running) fail("table read requested while a write-back is pending");
        if (cycle - note_cycle <= 2) table_held++;
      end
      if (loaded.valid && loaded.ready && loaded.job.harq_state == HARQ_PENDING) begin
        wb_running <= 1'b1;
      end else if (wb_note) begin
        wb_running <= 1'b0;
        note_cycle <= cycle;
      end
      req_waiting <= table_rd.req_valid && !table_rd.req_ready;
    end
  end

  // ===========================================================================
  // Iteration control and address checks
  // ===========================================================================
  initial begin
    half.job_switch  = 1'b0;
    half.job_drop    = 1'b0;
    half.half_start  = 1'b0;
    half.half_index  = '0;
    half.constituent = 1'b0;
    half.hd_set      = 1'b0;
    job_out.ready    = 1'b0;
    addr.ready       = 1'b0;
  end

  int ready_percent = 90;

  task automatic check_geometry(input job_t job);
    int k;
    int windows;
    int first[8];
    k       = int'(job.k);
    windows = int'(job.windows);
    for (int b = 0; b < 8; b++) first[b] = k / 2;
    for (int pair = k / 2 - 1; pair >= 0; pair--) begin
      int bank;
      bank = subbank_of(2 * pair, k, windows) / 2;
      for (int b = 0; b <= bank; b++) if (first[b] > pair) first[b] = pair;
    end
    if (addr.valid) fail("address valid in the job_switch cycle");
    if (int'(addr.geom_k) != k) fail($sformatf("geometry K %0d, expected %0d", addr.geom_k, k));
    if (addr.geom_table != (job.ilv_mode == ILV_TABLE)) fail("geometry table flag wrong");
    for (int b = 0; b < 8; b++) begin
      if (int'(addr.geom_bank_start[b]) != first[b]) begin
        fail($sformatf(
             "K %0d M %0d bank %0d starts at %0d, expected %0d",
             k,
             windows,
             b,
             addr.geom_bank_start[b],
             first[b]
             ));
      end
    end
  endtask

  task automatic run_half(input job_t job, input int h);
    int k;
    int windows;
    int steps;
    int beats;
    bit covered[];
    int perm[$];
    k       = int'(job.k);
    windows = int'(job.windows);
    steps   = k / windows;
    beats   = steps / 2;
    covered = new[k];
    if (job.ilv_mode == ILV_TABLE) perm = tables[int'(job.table_addr)];

    @(negedge clk);
    half.half_start  = 1'b1;
    half.half_index  = HALF_W'(h);
    half.constituent = h[0];
    half.hd_set      = h[0];
    @(negedge clk);
    half.half_start = 1'b0;

    for (int t = 0; t < beats;) begin
      addr.ready = ($urandom % 100) < ready_percent;
      #1;
      if (addr.valid && addr.ready) begin
        int used[int];
        for (int w = 0; w < 8; w++) begin
          for (int parity = 0; parity < 2; parity++) begin
            int lane;
            int j;
            int expected;
            lane = 2 * w + parity;
            if (addr.lane_en[lane] != (w < windows)) fail($sformatf("lane %0d enable", lane));
            if (w >= windows) continue;
            j = w * steps + 2 * t + parity;
            if (h % 2 == 0) expected = j;
            else if (job.ilv_mode == ILV_QPP) expected = qpp(k, int'(job.f1), int'(job.f2), j);
            else expected = perm[j];
            if (int'(addr.addr[lane]) != expected) begin
              fail($sformatf(
                   "K %0d M %0d half %0d beat %0d lane %0d: %0d, expected %0d",
                   k,
                   windows,
                   h,
                   t,
                   lane,
                   addr.addr[lane],
                   expected
                   ));
            end else begin
              int subbank;
              if (covered[expected]) fail($sformatf("address %0d repeated", expected));
              covered[expected] = 1'b1;
              subbank = subbank_of(expected, k, windows);
              if (job.ilv_mode == ILV_QPP || h % 2 == 0) begin
                if (used.exists(subbank)) begin
                  fail($sformatf("K %0d M %0d beat %0d: sub-bank %0d twice", k, windows, t, subbank
                       ));
                end
                used[subbank] = 1;
              end
            end
          end
        end
        if (addr.last != (t == beats - 1))
          fail($sformatf("last flag on beat %0d of %0d", t, beats));
        t++;
        beats_checked++;
        last_progress = cycle;
      end
      @(negedge clk);
    end
    addr.ready = 1'b0;
    foreach (covered[a]) if (!covered[a]) fail($sformatf("address %0d never issued", a));
    repeat (rand_range(0, 4)) @(negedge clk);
  endtask

  task automatic take_token(output token_t token, output job_t got);
    job_out.ready = 1'b0;
    forever begin
      @(negedge clk);
      job_out.ready = ($urandom % 4) != 0;
      #1;
      if (job_out.valid && job_out.ready) break;
    end
    got = job_out.job;
    @(negedge clk);
    job_out.ready = 1'b0;
    if (sent.size() == 0) begin
      fail("token out with none sent");
      token.job    = got;
      token.halves = 0;
      return;
    end
    token = sent.pop_front();
    last_progress = cycle;
  endtask

  task automatic control(input int count);
    for (int n = 0; n < count; n++) begin
      token_t token;
      job_t   got;
      job_t   expected;
      take_token(token, got);
      expected = expected_out(token.job);
      if (got !== expected) begin
        fail($sformatf(
             "token %0d: status %0d detail %0h, expected %0d %0h",
             n,
             got.status,
             got.err_field,
             expected.status,
             expected.err_field
             ));
        continue;
      end
      jobs_checked++;
      if (got.status != ST_OK) continue;

      // Hand over at a random distance behind the token
      repeat (rand_range(0, 30)) @(negedge clk);
      while (!half.agu_ready) @(negedge clk);
      half.job_switch = 1'b1;
      #1;
      check_geometry(got);
      @(negedge clk);
      half.job_switch = 1'b0;
      last_switch     = cycle;
      for (int h = 0; h < token.halves; h++) run_half(got, h);
    end
  endtask

  // Preparation time of QPP jobs, from the later of acceptance and the free
  // shadow to agu_ready
  always @(posedge clk) begin
    if (rst_n && half.agu_ready && !ready_seen) begin
      if (accept_times.size() == 0) begin
        fail("agu_ready without an accepted job");
      end else begin
        longint since;
        since = accept_times.pop_front();
        if (since >= 0) begin
          int latency;
          latency = int'(cycle - ((since > last_switch) ? since : last_switch));
          if (latency > prep_worst) prep_worst = latency;
          if (latency >= PREP_LIMIT) fail($sformatf("start values took %0d cycles", latency));
        end
      end
    end
    ready_seen <= rst_n && half.agu_ready;
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Every legal K and M in QPP mode, natural then interleaved half
  task automatic test_sweep();
    int count;
    count = 0;
    fork
      begin
        for (int k = K_MIN; k <= K_MAX; k += 8) begin
          for (int windows = 1; windows <= 8; windows *= 2) begin
            if ((k / windows) % 2 == 0 && k % windows == 0) send(qpp_job(k, windows), 2);
          end
        end
      end
      begin
        for (int k = K_MIN; k <= K_MAX; k += 8) begin
          for (int windows = 1; windows <= 8; windows *= 2) begin
            if ((k / windows) % 2 == 0 && k % windows == 0) count++;
          end
        end
        control(count);
      end
    join
  endtask

  // Tables good and bad, failed tokens, QPP jobs between, backpressure
  task automatic test_table();
    job_t jobs[$];
    int halves[$];
    int special[$] = '{40, 48, 6144, 6136, 6128, 6120, 3080, 1024, 104};
    for (int n = 0; n < 60; n++) begin
      int   k;
      int   windows;
      int   pick;
      job_t job;
      k       = (n < special.size()) ? special[n] : 8 * rand_range(5, 768);
      windows = legal_windows(k);
      pick    = $urandom % 16;
      if (pick < 6) job = table_job(k, windows, 0);
      else if (pick < 8) job = one_bank_job(k, windows);
      else if (pick < 9) job = table_job(k, windows, 1);
      else if (pick < 10) job = table_job(k, windows, 2);
      else if (pick < 11) job = table_job(k, windows, 3);
      else if (pick < 14) job = qpp_job(k, windows);
      else begin
        job           = qpp_job(k, windows);
        job.status    = status_e'(rand_range(1, 5));
        job.err_field = 8'($urandom);
      end
      jobs.push_back(job);
      halves.push_back(rand_range(2, 4));
    end
    ready_percent = 70;
    fork
      foreach (jobs[n]) send(jobs[n], halves[n]);
      control(jobs.size());
    join
  endtask

  // Entries at the limit K, bad entries before a read error, and good tables
  // after bad ones, each size with a partial last beat or a full one
  task automatic test_edges();
    job_t jobs [$];
    int   sizes[$] = '{40, 48, 104, 1000, 6136, 6144};
    foreach (sizes[n]) begin
      jobs.push_back(table_job(sizes[n], legal_windows(sizes[n]), 4));
      jobs.push_back(table_job(sizes[n], legal_windows(sizes[n]), 0));
      jobs.push_back(table_job(sizes[n], legal_windows(sizes[n]), 5));
      jobs.push_back(table_job(sizes[n], legal_windows(sizes[n]), 4));
      jobs.push_back(table_job(sizes[n], legal_windows(sizes[n]), 5));
    end
    ready_percent = 80;
    fork
      foreach (jobs[n]) send(jobs[n], 2);
      control(jobs.size());
    join
  endtask

  // Reset in the middle of a stream, then a clean job
  task automatic test_reset();
    job_t   job;
    token_t token;
    job_t   got;
    job = qpp_job(6144, 8);
    fork
      send(job, 2);
      begin
        take_token(token, got);
        while (!half.agu_ready) @(negedge clk);
        half.job_switch = 1'b1;
        @(negedge clk);
        half.job_switch  = 1'b0;
        half.half_start  = 1'b1;
        half.constituent = 1'b1;
        @(negedge clk);
        half.half_start = 1'b0;
        addr.ready = 1'b1;
        repeat (rand_range(20, 200)) @(negedge clk);
      end
    join
    rst_n = 1'b0;
    addr.ready = 1'b0;
    repeat (3) @(negedge clk);
    if (addr.valid || half.agu_ready || job_out.valid) fail("state left over after reset");
    rst_n = 1'b1;
    sent.delete();
    accept_times.delete();
    last_switch = cycle;
    fork
      begin
        send(qpp_job(4096, 4), 3);
        send(table_job(2000, 2, 0), 3);
      end
      control(2);
    join
  endtask

  // Table and QPP jobs while write-backs of earlier tokens come and go. A
  // table read that would start during a write-back must start two cycles
  // after its wb_note.
  task automatic test_wb_hold();
    job_t jobs  [$];
    int   halves[$];
    for (int n = 0; n < 40; n++) begin
      int k;
      int windows;
      k       = 8 * rand_range(5, 768);
      windows = legal_windows(k);
      if ($urandom % 5 < 3) jobs.push_back(table_job(k, windows, 0));
      else jobs.push_back(qpp_job(k, windows));
      halves.push_back(2);
    end
    ready_percent = 90;
    wb_source_on  = 1'b1;
    fork
      wb_source();
      begin
        fork
          foreach (jobs[n]) send(jobs[n], halves[n]);
          control(jobs.size());
        join
        wb_source_on = 1'b0;
      end
    join
    $display("write-backs %0d, table reads held to their wb_note %0d", wb_count, table_held);
    if (table_held < 3) fail($sformatf("only %0d table reads were held", table_held));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sweep";
    process::self().srandom(seed);
    $display("agu test %s seed %0d", test_name, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "sweep":   test_sweep();
      "table":   test_table();
      "reset":   test_reset();
      "edges":   test_edges();
      "wb_hold": test_wb_hold();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(negedge clk);
    if (sent.size() != 0) fail($sformatf("%0d tokens never came out", sent.size()));

    $display("jobs %0d, beats %0d, worst QPP preparation %0d cycles", jobs_checked, beats_checked,
             prep_worst);
    if (errors == 0 && jobs_checked > 0) $display("PASS agu %s", test_name);
    else $display("FAIL agu %s: %0d errors", test_name, errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > longint'(STALL_LIMIT)) begin
      $display("FAIL agu %s: no progress for %0d cycles", test_name, STALL_LIMIT);
      $finish;
    end
  end

endmodule
