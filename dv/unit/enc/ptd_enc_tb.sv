// =============================================================================
// ptd_enc_tb.sv : encoder and rate matcher unit testbench
// =============================================================================

module ptd_enc_tb;
  import ptd_pkg::*;
  import ptd_enc_tb_pkg::*;

  localparam u64 WATCHDOG_BASE = 20_000;
  localparam u64 WATCHDOG_JOB = 20_000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_dma_rd_if in_rd ();
  ptd_dma_wr_if out_wr ();

  ptd_encoder u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .job_in (job_in.dst),
      .job_out(job_out.src),
      .in_rd  (in_rd.client),
      .out_wr (out_wr.client)
  );

  ptd_enc_tb_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (in_rd.dma),
      .wr   (out_wr.dma)
  );

  // ===========================================================================
  // Settings
  // ===========================================================================
  string       test_name;
  string       vectors;
  int unsigned seed;
  real         rate_min;
  bit          rate_check;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("vectors=%s", vectors)) vectors = {test_name, ".vec"};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rate_check = $value$plusargs("rate_min=%f", rate_min) != 0;
    void'($urandom(seed));
    if (!read_vectors(vectors)) begin
      $display("FAIL enc %s: cannot read %s", test_name, vectors);
      $finish;
    end
    $display("enc %s: %0d jobs, seed %0d", test_name, jobs.size(), seed);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Peaks of the output beat queue and the completion queue, which the runs
  // with a slow output port must reach
  int unsigned queue_peak;
  int unsigned queue_min;
  int unsigned done_peak;
  int unsigned done_min;

  initial begin
    if (!$value$plusargs("queue_min=%d", queue_min)) queue_min = 0;
    if (!$value$plusargs("done_min=%d", done_min)) done_min = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_peak <= 0;
      done_peak  <= 0;
    end else begin
      if (int'(u_dut.u_write.held) > queue_peak) queue_peak <= int'(u_dut.u_write.held);
      if (int'(u_dut.u_write.done_count) > done_peak) done_peak <= int'(u_dut.u_write.done_count);
    end
  end

  // ===========================================================================
  // Job tokens
  // ===========================================================================
  // Fields that encode jobs do not use carry random values
  function automatic job_t token_of(int index);
    job_t token;
    token = job_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    token.ring = RING_ENC;
    token.ring_index = ring_idx_t'(index);
    token.tag = jobs[index].tag;
    token.op = OP_ENCODE;
    token.k = jobs[index].k;
    token.memory = jobs[index].memory;
    token.poly_fb = jobs[index].poly_fb;
    token.poly_ff = jobs[index].poly_ff;
    token.ilv_mode = ilv_mode_e'(jobs[index].ilv_mode);
    token.f1 = jobs[index].f1;
    token.f2 = jobs[index].f2;
    token.e = jobs[index].e;
    token.k0 = jobs[index].k0;
    token.punct_mask = jobs[index].punct_mask;
    token.punct_period = jobs[index].punct_period;
    token.in_addr = addr_t'(jobs[index].in_addr);
    token.table_addr = addr_t'(jobs[index].table_addr);
    token.out_addr = addr_t'(jobs[index].out_addr);
    token.status = status_e'(jobs[index].status);
    token.err_field = jobs[index].detail;
    return token;
  endfunction

  u64 first_accept;
  int next_job;

  // A reset drops every job, and the list is sent again from the start
  always @(posedge clk) begin
    if (!rst_n) begin
      job_in.valid <= 1'b0;
      next_job = 0;
    end else begin
      if (job_in.valid && job_in.ready) begin
        if (next_job == 0) first_accept = cycle;
        next_job++;
      end
      if (!job_in.valid || job_in.ready) begin
        if (next_job < jobs.size() && !chance(gap_pct)) begin
          job_in.valid <= 1'b1;
          job_in.job   <= token_of(next_job);
        end else begin
          job_in.valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  u64 reset_at;
  u64 reset_end;

  initial begin
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    rst_n     = 1'b0;
    reset_end = 0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_at != 0) begin
      while (cycle < reset_at) @(posedge clk);
      if (done_count == 0 || done_count >= jobs.size()) begin
        $display("FAIL enc %s: reset at cycle %0d is not in mid-traffic", test_name, reset_at);
        errors++;
      end
      $display("enc %s: reset at cycle %0d after %0d jobs", test_name, cycle, done_count);
      rst_n <= 1'b0;
      repeat (5) @(posedge clk);
      write_count.delete();
      write_done.delete();
      done_cycle.delete();
      reset_end = cycle;
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // Completions
  // ===========================================================================
  int unsigned done_count;
  int unsigned errors;
  u64          done_cycle [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_out.ready <= 1'b0;
      done_count = 0;
    end else begin
      if (job_out.valid && job_out.ready) check_completion(job_out.job);
      job_out.ready <= chance(100 - gap_pct / 2);
    end
  end

  function automatic void fail(string message);
    $display("FAIL enc %s: job %0d: %s", test_name, done_count, message);
    errors++;
  endfunction

  function automatic void check_completion(job_t token);
    tb_job_t expect_job;
    u64      out_addr;
    bit      write_failed;
    if (done_count >= jobs.size()) begin
      fail("completion without a job");
      return;
    end
    expect_job = jobs[done_count];
    out_addr   = expect_job.out_addr;
    if (token.ring_index != ring_idx_t'(done_count) || token.tag != expect_job.tag
        || token.ring != RING_ENC) begin
      fail($sformatf("out of order: index %0d tag %h", token.ring_index, token.tag));
    end
    if (token.status != status_e'(expect_job.exp_status) ||
        token.err_field != expect_job.exp_detail) begin
      fail($sformatf(
           "status %0d detail %h, model %0d detail %h",
           token.status,
           token.err_field,
           expect_job.exp_status,
           expect_job.exp_detail
           ));
    end
    write_failed = expect_job.exp_status == ST_DMA_ERR &&
        expect_job.exp_detail[3:0] == XFER_ENC_OUT;
    if (expect_job.exp_status == ST_OK || write_failed) begin
      if (!write_count.exists(out_addr) || write_count[out_addr] != 1) begin
        fail("output not written exactly once");
      end else if (!write_done.exists(out_addr)) begin
        fail("completion before the write response");
      end
    end else if (write_count.exists(out_addr)) begin
      fail("output written for a failed job");
    end
    if (expect_job.exp_status == ST_OK) begin
      for (int i = 0; i < expect_job.expected.size(); i++) begin
        if (peek(out_addr + u64'(i)) != expect_job.expected[i]) begin
          fail($sformatf(
               "byte %0d is %h, model %h (K %0d E %0d k0 %0d)",
               i,
               peek(
                   out_addr + u64'(i)
               ),
               expect_job.expected[i],
               expect_job.k,
               expect_job.e,
               expect_job.k0
               ));
          break;
        end
      end
    end
    done_cycle.push_back(cycle);
    done_count++;
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================
  initial begin
    u64 limit;
    errors = 0;
    wait (rst_n === 1'b1);
    limit = WATCHDOG_BASE + WATCHDOG_JOB * u64'(jobs.size());
    while ((done_count < jobs.size() ||
            (reset_at != 0 && (reset_end == 0 || cycle < reset_end + 2)))
           && cycle < limit + reset_end) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (done_count < jobs.size()) begin
      $display("FAIL enc %s: watchdog, %0d of %0d jobs done after %0d cycles", test_name,
               done_count, jobs.size(), cycle);
      $display("  pointers tail %0d issue %0d loaded %0d code %0d coded %0d rate %0d head %0d",
               u_dut.tail, u_dut.issue_ptr, u_dut.loaded_ptr, u_dut.code_ptr, u_dut.coded_ptr,
               u_dut.rate_ptr, u_dut.head);
      $display("  lanes idle %0d, rate busy %0d, write idle %0d, setup busy %0d ready %b",
               u_dut.lanes_idle, u_dut.rate_busy, u_dut.write_idle, u_dut.setup_busy,
               u_dut.setup_ready);
      $finish;
    end else begin
      report_rate();
    end
  end

  function automatic void report_rate();
    u64  bits_total;
    u64  bits_after_first;
    real sustained;
    real overall;
    bits_total       = 0;
    bits_after_first = 0;
    foreach (jobs[i]) begin
      bits_total += u64'(jobs[i].e);
      if (i > 0) bits_after_first += u64'(jobs[i].e);
    end
    overall = real'(bits_total) / real'(done_cycle[$] - first_accept);
    sustained = (jobs.size() > 1)
              ? real'(bits_after_first) / real'(done_cycle[$] - done_cycle[0]) : overall;
    $display("enc %s: %0d bits in %0d cycles, %0.2f bits per cycle overall, %0.2f sustained",
             test_name, bits_total, done_cycle[$] - first_accept, overall, sustained);
    $display("enc %s: at most %0d reads and %0d writes in flight, %0d beats and %0d jobs queued",
             test_name, u_mem.rd_peak, u_mem.wr_peak, queue_peak, done_peak);
    if (queue_peak < queue_min || done_peak < done_min) begin
      $display("FAIL enc %s: at most %0d beats and %0d jobs queued, the run needs %0d and %0d",
               test_name, queue_peak, done_peak, queue_min, done_min);
      errors++;
    end
    if (rate_check && sustained < rate_min) begin
      $display("FAIL enc %s: sustained %0.2f bits per cycle is below %0.2f", test_name, sustained,
               rate_min);
      errors++;
    end
    if (errors == 0) $display("PASS enc %s", test_name);
    else $display("FAIL enc %s: %0d errors", test_name, errors);
    $finish;
  endfunction

endmodule
