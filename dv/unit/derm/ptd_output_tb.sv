// =============================================================================
// ptd_output_tb.sv : output-stage testbench
// =============================================================================

module ptd_output_tb
  import ptd_pkg::*;
  import ptd_derm_tb_pkg::*;
#(
    parameter bit SOFT_OUT_EN = 1'b1
);

  localparam int unsigned WATCHDOG = 50_000;
  localparam int unsigned HD_WORDS = K_MAX / 64;
  localparam int unsigned SETS = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_hd_rd_if hd ();
  ptd_soft_rd_if soft_rd ();
  ptd_dma_wr_if hard_wr ();
  ptd_dma_wr_if soft_wr ();
  logic set_release;
  logic set_release_set;

  ptd_output #(
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_in         (job_in.dst),
      .job_out        (job_out.src),
      .hd_rd          (hd.reader),
      .soft_rd        (soft_rd.reader),
      .hard_wr        (hard_wr.client),
      .soft_wr        (soft_wr.client),
      .set_release    (set_release),
      .set_release_set(set_release_set)
  );

  ptd_derm_tb_wr u_hard_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (hard_wr.dma)
  );

  ptd_derm_tb_wr u_soft_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (soft_wr.dma)
  );

  // ===========================================================================
  // Decision sets
  // ===========================================================================
  logic [63:0] hd_words[SETS][HD_WORDS];
  logic [7:0] soft_values[SETS][K_MAX];
  int set_k[SETS];
  bit reserved[SETS];
  int releases;

  always @(posedge clk) begin
    if (hd.re) begin
      hd.data <= hd_words[hd.set][hd.word];
      if (rst_n && !reserved[hd.set]) begin
        fail($sformatf("hard-decision read of free set %0d word %0d at %0d", hd.set, hd.word, cycle
             ));
      end
    end
    if (rst_n && set_release) begin
      if (!reserved[set_release_set]) begin
        fail($sformatf("release of free set %0d", set_release_set));
      end
      reserved[set_release_set] = 1'b0;
      releases++;
    end
  end

  // Soft stream with random gaps
  int   soft_beat;
  int   soft_beats;
  logic soft_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_rd.busy  <= 1'b0;
      soft_rd.valid <= 1'b0;
      soft_rd.last  <= 1'b0;
    end else begin
      if (soft_rd.start) begin
        if (soft_rd.busy) begin
          fail("soft stream started while busy");
        end
        soft_set   = soft_rd.set;
        soft_beat  = 0;
        soft_beats = (set_k[soft_rd.set] + 31) / 32;
        soft_rd.busy <= 1'b1;
      end else if (soft_rd.busy) begin
        if (soft_rd.valid && soft_rd.ready) begin
          soft_beat++;
        end
        if (soft_beat == soft_beats) begin
          soft_rd.valid <= 1'b0;
          soft_rd.busy  <= 1'b0;
        end else if (!(soft_rd.valid && !soft_rd.ready) && !stall()) begin
          beat_t data;
          for (int i = 0; i < 32; i++) begin
            data[8*i+:8] = (soft_beat * 32 + i < set_k[soft_set]) ?
                soft_values[soft_set][soft_beat*32+i] : 8'hEE;
          end
          soft_rd.data  <= data;
          soft_rd.last  <= (soft_beat == soft_beats - 1);
          soft_rd.valid <= 1'b1;
        end else if (!(soft_rd.valid && !soft_rd.ready)) begin
          soft_rd.valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================
  localparam int JOBS = 40;
  localparam int AFTER_RESET = 12;
  localparam int ALL_JOBS = JOBS + AFTER_RESET;

  typedef struct {
    job_t token;
    int   fault;
    int   resp;
  } out_job_t;

  out_job_t jobs[ALL_JOBS];
  logic [63:0] job_words[ALL_JOBS][HD_WORDS];
  logic [7:0] job_values[ALL_JOBS][K_MAX];
  longint unsigned cycle;
  longint unsigned progress;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle    = 0;
      progress = 0;
    end else begin
      cycle++;
      if (cycle - progress > longint'(WATCHDOG)) begin
        $display("FAIL output: watchdog, no job finished for %0d cycles", WATCHDOG);
        $fatal(1);
      end
    end
  end

  function automatic longint unsigned out_base(input out_job_t d);
    return longint'(d.token.out_addr);
  endfunction

  function automatic longint unsigned soft_base(input out_job_t d);
    return longint'(d.token.soft_addr);
  endfunction

  function automatic out_job_t make_job(input int index);
    out_job_t j;
    k_t k;
    k = (index == 0) ? k_t'(40) : (index == 1) ? k_t'(6144) : k_t'(8 * (5 + $urandom % 764));
    j.token = '0;
    j.token.ring_index = ring_idx_t'(index);
    j.token.tag = 32'hC000_0000 + 32'(index);
    j.token.op = OP_DECODE;
    j.token.k = k;
    j.token.soft_out = SOFT_OUT_EN && (($urandom % 3) != 0);
    j.token.out_addr = addr_t'(64'h61_0000_0000 + 64'(index) * 64'h4_0000 + 64'($urandom % 64));
    j.token.soft_addr = addr_t'(64'h62_0000_0000 + 64'(index) * 64'h4_0000 + 64'($urandom % 64));
    j.token.hd_set = 1'(index % 2);
    j.token.harq_state = HARQ_UPDATED;
    j.token.stats = job_stats_t'($urandom);
    j.token.status = (index % 9 == 5) ? ST_BAD_FIELD : ST_OK;
    j.token.err_field = (index % 9 == 5) ? 8'd11 : 8'd0;
    j.fault = (index % 7 == 3) ? 1 : (index % 11 == 4 && j.token.soft_out) ? 2 : 0;
    j.resp = 2 + ($urandom % 2);
    return j;
  endfunction

  // Procedural threads sample on the falling edge, after the design updated
  task automatic produce(input int first, input int last);
    for (int j = first; j < last; j++) begin
      out_job_t d;
      d = jobs[j];
      @(negedge clk);
      while (reserved[d.token.hd_set]) begin
        @(negedge clk);
      end

      // fill the set the job will read
      if (d.token.status == ST_OK) begin
        reserved[d.token.hd_set] = 1'b1;
        set_k[d.token.hd_set] = int'(d.token.k);
        for (int w = 0; w < int'(HD_WORDS); w++) begin
          job_words[j][w] = {$urandom, $urandom};
          hd_words[d.token.hd_set][w] = job_words[j][w];
        end
        for (int i = 0; i < int'(d.token.k); i++) begin
          job_values[j][i] = 8'($urandom);
          soft_values[d.token.hd_set][i] = job_values[j][i];
        end
        if (d.fault == 1) begin
          write_faults.push_back('{out_base(d), out_base(d) + 1, 0, 2'(d.resp)});
        end else if (d.fault == 2) begin
          write_faults.push_back('{soft_base(d), soft_base(d) + 1, 0, 2'(d.resp)});
        end
      end

      job_in.valid <= 1'b1;
      job_in.job   <= d.token;
      while (!job_in.ready) begin
        @(negedge clk);
      end
      @(posedge clk);
      job_in.valid <= 1'b0;
    end
  endtask

  // Expected bytes are packed here from the set words
  task automatic check_job(input int index, input job_t got);
    out_job_t d;
    job_t want;
    int k;
    int mismatches;
    d = jobs[index];
    k = int'(d.token.k);
    mismatches = 0;
    want = d.token;
    if (d.token.status == ST_OK && d.fault != 0) begin
      want.status    = ST_DMA_ERR;
      want.err_field = {2'b00, 2'(d.resp), (d.fault == 1) ? XFER_HARD : XFER_SOFT};
    end
    if (got !== want) begin
      fail($sformatf(
           "job %0d: token status %0d detail %02x, expected %0d %02x",
           index,
           got.status,
           got.err_field,
           want.status,
           want.err_field
           ));
    end
    if (d.token.status != ST_OK) begin
      if (write_count.exists(out_base(d)) || write_count.exists(soft_base(d))) begin
        fail($sformatf("job %0d: failed token wrote output", index));
      end
      return;
    end
    if (d.fault != 1) begin
      for (int b = 0; b < k / 8; b++) begin
        logic [7:0] expected;
        expected = job_words[index][b/8][8*(b%8)+:8];
        if (mem_read(out_base(d) + longint'(b)) !== expected) begin
          mismatches++;
        end
      end
      if (mem.exists(out_base(d) - 1) || mem.exists(out_base(d) + longint'(k) / 8)) begin
        fail($sformatf("job %0d: hard-decision write outside the buffer", index));
      end
    end
    if (d.token.soft_out && d.fault != 2) begin
      for (int i = 0; i < k; i++) begin
        if (mem_read(soft_base(d) + longint'(i)) !== job_values[index][i]) begin
          mismatches++;
        end
      end
      if (mem.exists(soft_base(d) - 1) || mem.exists(soft_base(d) + longint'(k))) begin
        fail($sformatf("job %0d: soft-output write outside the buffer", index));
      end
    end
    if (!d.token.soft_out && write_count.exists(soft_base(d))) begin
      fail($sformatf("job %0d: soft output written without SOFT_OUT", index));
    end
    if (mismatches != 0) begin
      fail($sformatf("job %0d (K %0d): %0d output bytes differ", index, k, mismatches));
    end
  endtask

  int ok_jobs;
  int accepted;
  int checked;
  bit hold_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted = 0;
    end else if (job_in.valid && job_in.ready) begin
      accepted++;
    end
  end

  task automatic consume(input int first, input int last);
    for (int j = first; j < last; j++) begin
      job_t got;
      @(negedge clk);
      while (!job_out.valid || hold_ready) begin
        @(negedge clk);
      end
      repeat ($urandom % 3) @(negedge clk);
      job_out.ready <= 1'b1;
      got = job_out.job;
      @(posedge clk);
      job_out.ready <= 1'b0;
      progress = cycle;
      check_job(j, got);
      if (jobs[j].token.status == ST_OK) begin
        ok_jobs++;
      end
      checked++;
    end
  endtask

  // ===========================================================================
  // Reset under traffic
  // ===========================================================================
  localparam string BENCH = "output";

  `include "ptd_derm_tb_reset.svh"

  assign beat_taken = {
    soft_rd.valid && soft_rd.ready,
    soft_wr.data_valid && soft_wr.data_ready,
    hard_wr.data_valid && hard_wr.data_ready
  };
  assign beat_last = {soft_rd.last, soft_wr.data_last, hard_wr.data_last};

  function automatic int point_index(input string name);
    if (name == "hard") return 0;
    if (name == "soft") return 1;
    if (name == "stream") return 2;
    return -1;
  endfunction

  function automatic int point_jobs();
    return JOBS;
  endfunction

  // The first two and the last two jobs are never a reset point
  function automatic bit eligible(input int index);
    out_job_t d;
    d = jobs[index];
    if (index < 2 || index >= JOBS - 2) return 1'b0;
    if (d.token.status != ST_OK || d.fault != 0) return 1'b0;
    if (reset_at == "soft" || reset_at == "stream") return d.token.soft_out;
    return 1'b1;
  endfunction

  function automatic int point_beats();
    int bytes;
    bytes = int'(jobs[reset_job].token.k);
    if (reset_at == "hard") bytes = bytes / 8;
    return (bytes + 31) / 32;
  endfunction

  function automatic string active_outputs();
    string names;
    names = "";
    if (job_out.valid !== 1'b0) names = {names, " job_out.valid"};
    if (hard_wr.req_valid !== 1'b0) names = {names, " hard_wr.req_valid"};
    if (hard_wr.data_valid !== 1'b0) names = {names, " hard_wr.data_valid"};
    if (soft_wr.req_valid !== 1'b0) names = {names, " soft_wr.req_valid"};
    if (soft_wr.data_valid !== 1'b0) names = {names, " soft_wr.data_valid"};
    if (hd.re !== 1'b0) names = {names, " hd_rd.re"};
    if (soft_rd.start !== 1'b0) names = {names, " soft_rd.start"};
    if (set_release !== 1'b0) names = {names, " set_release"};
    return names;
  endfunction

  int abandoned;
  int checked_before;
  longint unsigned reset_cycle;

  task automatic reset_under_traffic();
    abandoned      = accepted - checked;
    checked_before = checked;
    reset_cycle    = cycle;
    $display("INFO output: reset at cycle %0d for %0d cycles, point %s %s of job %0d", cycle,
             reset_cycles, reset_at, reset_beat, reset_job);
    $display("INFO output: %0d jobs checked, %0d abandoned", checked, abandoned);
    $display("INFO output: asserted before the reset:%s", active_outputs());

    rst_n         <= 1'b0;
    job_in.valid  <= 1'b0;
    job_out.ready <= 1'b0;
    hold_ready   = 1'b0;
    backpressure = 1'b0;
    for (int c = 1; c <= reset_cycles; c++) begin
      @(posedge clk);
      check_quiet($sformatf("reset cycle %0d of %0d", c, reset_cycles));
    end
    @(negedge clk);

    // Only what the abandoned jobs left is cleared. The error count stays, and
    // the jobs after the reset write to buffers of their own.
    write_faults.delete();
    write_count.delete();
    for (int set = 0; set < int'(SETS); set++) begin
      reserved[set] = 1'b0;
    end
    releases = 0;
    ok_jobs  = 0;
    checked  = 0;
    rst_n <= 1'b1;

    // nothing left over
    for (int c = 1; c <= int'(QUIET_AFTER_RESET); c++) begin
      check_quiet($sformatf("cycle %0d after reset", c));
      @(negedge clk);
    end
  endtask

  // Every write request after the reset must open a buffer of a later job
  function automatic void check_stray_writes();
    foreach (write_count[address]) begin
      bit known;
      known = 1'b0;
      for (int j = JOBS; j < ALL_JOBS; j++) begin
        if (address == out_base(jobs[j]) || address == soft_base(jobs[j])) known = 1'b1;
      end
      if (!known) fail($sformatf("write request to %h after reset, not a later buffer", address));
    end
  endfunction

  task automatic run_with_reset();
    bit reached;
    reached = 1'b0;
    fork
      begin
        fork
          produce(0, JOBS);
          consume(0, JOBS);
        join
      end
      begin
        wait_point();
        reached = 1'b1;
      end
    join_any
    disable fork;
    if (!reached) begin
      $display("FAIL output: reset point %s never came, every job retired", reset_at);
      $fatal(1);
    end
    reset_under_traffic();
    fork
      produce(JOBS, ALL_JOBS);
      consume(JOBS, ALL_JOBS);
    join
  endtask

  initial begin
    int count;
    job_in.valid  = 1'b0;
    job_in.job    = '0;
    job_out.ready = 1'b0;
    ok_jobs       = 0;
    checked       = 0;
    hold_ready    = 1'b0;
    @(posedge rst_n);
    if (reset_at == "") begin
      count = JOBS;
      fork
        produce(0, JOBS);
        consume(0, JOBS);
      join
    end else begin
      count = AFTER_RESET;
      run_with_reset();
    end

    repeat (10) @(posedge clk);
    if (checked != count) begin
      fail($sformatf("%0d of %0d jobs checked", checked, count));
    end
    if (releases != ok_jobs) begin
      fail($sformatf("%0d set releases for %0d decoded jobs", releases, ok_jobs));
    end
    if (reset_at != "") check_stray_writes();
    if (errors != 0) begin
      $display("FAIL output %0d errors", errors);
      $fatal(1);
    end
    if (reset_at == "") begin
      $display("PASS output: %0d jobs", JOBS);
    end else begin
      $display("PASS output: %0d jobs, reset at cycle %0d, %0d abandoned, %0d jobs after it",
               checked_before, reset_cycle, abandoned, AFTER_RESET);
    end
    $finish;
  end

  initial begin
    int seed;
    int value;
    rst_n    = 1'b0;
    releases = 0;
    for (int s = 0; s < int'(SETS); s++) begin
      reserved[s] = 1'b0;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if ($value$plusargs("stall=%d", value)) begin
      stall_percent = value;
    end
    if ($value$plusargs("lat_min=%d", value)) begin
      latency_min = value;
    end
    if ($value$plusargs("lat_max=%d", value)) begin
      latency_max = value;
    end
    for (int j = 0; j < JOBS; j++) begin
      jobs[j] = make_job(j);
    end
    read_reset_point();
    if (reset_at != "") begin
      for (int j = JOBS; j < ALL_JOBS; j++) begin
        jobs[j] = make_job(j);
      end
      draw_point();
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
