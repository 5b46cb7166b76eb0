// =============================================================================
// ptd_siso_engine_tb.sv : SISO engine testbench against model vectors
// =============================================================================

module ptd_siso_engine_tb;
  import ptd_pkg::*;

  localparam int SUBWIN_IDX_W = 8;
  localparam int LATENCY_MAX = 32;

  // ===========================================================================
  // Clock, reset and engine
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic       [      POLY_W-1:0]             cfg_poly_fb;
  logic       [      POLY_W-1:0]             cfg_poly_ff;
  logic       [         K_W-1:0]             cfg_steps;
  logic       [     SCALE_W-1:0]             cfg_scale;
  logic                                      en;
  logic                                      start;
  metric_t    [      STATES-1:0]             alpha0;
  logic                                      busy;
  logic                                      done;
  llr_ch_t    [             1:0]             in_ls;
  ext_t       [             1:0]             in_la;
  llr_ch_t    [             1:0]             in_lp;
  logic       [             1:0][   K_W-1:0] in_addr;
  logic       [             1:0]             in_hd;
  logic                                      bend_req;
  logic       [SUBWIN_IDX_W-1:0]             bend_idx;
  metric_t    [      STATES-1:0]             bend_vec;
  logic                                      bstart_valid;
  logic       [SUBWIN_IDX_W-1:0]             bstart_idx;
  metric_t    [      STATES-1:0]             bstart_vec;
  logic                                      aend_valid;
  metric_t    [      STATES-1:0]             aend_vec;
  logic                                      out_valid;
  logic       [             1:0][   K_W-1:0] out_addr;
  ext_entry_t [             1:0]             out_entry;
  logic       [             1:0][SOFT_W-1:0] out_soft;
  logic       [             1:0]             out_flip;

  ptd_siso_engine #(
      .SUBWIN_IDX_W(SUBWIN_IDX_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_poly_fb (cfg_poly_fb),
      .cfg_poly_ff (cfg_poly_ff),
      .cfg_steps   (cfg_steps),
      .cfg_scale   (cfg_scale),
      .en          (en),
      .start       (start),
      .alpha0      (alpha0),
      .busy        (busy),
      .done        (done),
      .in_ls       (in_ls),
      .in_la       (in_la),
      .in_lp       (in_lp),
      .in_addr     (in_addr),
      .in_hd       (in_hd),
      .bend_req    (bend_req),
      .bend_idx    (bend_idx),
      .bend_vec    (bend_vec),
      .bstart_valid(bstart_valid),
      .bstart_idx  (bstart_idx),
      .bstart_vec  (bstart_vec),
      .aend_valid  (aend_valid),
      .aend_vec    (aend_vec),
      .out_valid   (out_valid),
      .out_addr    (out_addr),
      .out_entry   (out_entry),
      .out_soft    (out_soft),
      .out_flip    (out_flip)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================
  // Windows are stored flat: step k of window w is entry step_base[w] + k,
  // and sub-window n is vector entry sub_base[w] + n.
  int win_steps[$];
  int win_fb[$];
  int win_ff[$];
  int win_scale[$];
  int win_alpha0[$][STATES];
  int win_aend[$][STATES];
  int step_base[$];
  int sub_base[$];

  int step_ls[$];
  int step_la[$];
  int step_lp[$];
  int step_addr[$];
  int step_hd[$];
  int exp_ext[$];
  int exp_hd[$];
  int exp_soft[$];
  int exp_flip[$];
  int sub_bend[$][STATES];
  int exp_bstart[$][STATES];

  int exp_metric_spread;
  int exp_cand_spread;
  bit have_spread;

  function automatic int subwindows(input int steps);
    return (steps + SUBWIN - 1) / SUBWIN;
  endfunction

  task automatic load_vectors(input string path);
    int    fd;
    int    code;
    string tag;
    int    v[9];
    int    vec[STATES];
    int    steps;
    int    subs;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    have_spread = 1'b0;
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) break;
      case (tag)
        "W": begin
          code = $fscanf(fd, "%d %d %d %d", v[0], v[1], v[2], v[3]);
          if (code != 4) $fatal(1, "short W record in %s", path);
          win_steps.push_back(v[0]);
          win_fb.push_back(v[1]);
          win_ff.push_back(v[2]);
          win_scale.push_back(v[3]);
          step_base.push_back(step_ls.size());
          sub_base.push_back(sub_bend.size());
        end
        "S": begin
          code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6],
                         v[7], v[8]);
          if (code != 9) $fatal(1, "short S record in %s", path);
          step_ls.push_back(v[0]);
          step_la.push_back(v[1]);
          step_lp.push_back(v[2]);
          step_addr.push_back(v[3]);
          step_hd.push_back(v[4]);
          exp_ext.push_back(v[5]);
          exp_hd.push_back(v[6]);
          exp_soft.push_back(v[7]);
          exp_flip.push_back(v[8]);
        end
        "A", "B", "X", "E": begin
          for (int s = 0; s < STATES; s++) begin
            if ($fscanf(fd, "%d", vec[s]) != 1) $fatal(1, "short %s record in %s", tag, path);
          end
          if (tag == "A") win_alpha0.push_back(vec);
          if (tag == "B") sub_bend.push_back(vec);
          if (tag == "X") exp_bstart.push_back(vec);
          if (tag == "E") win_aend.push_back(vec);
        end
        "M": begin
          code = $fscanf(fd, "%d %d", exp_metric_spread, exp_cand_spread);
          if (code != 2) $fatal(1, "short M record in %s", path);
          have_spread = 1'b1;
        end
        default: $fatal(1, "bad record %s in %s", tag, path);
      endcase
    end
    $fclose(fd);

    steps = 0;
    subs  = 0;
    foreach (win_steps[w]) begin
      steps += win_steps[w];
      subs += subwindows(win_steps[w]);
    end
    if (win_steps.size() == 0 || win_alpha0.size() != win_steps.size() ||
        win_aend.size() != win_steps.size() || step_ls.size() != steps ||
        sub_bend.size() != subs || exp_bstart.size() != subs)
      $fatal(1, "inconsistent vector file %s", path);
  endtask

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================
  int en_percent;
  int errors;
  int cycle;
  int feed_win;
  int feed_pair;
  bit feeding;
  int gap;
  int out_win;
  int out_seen;
  int bstart_seen;
  int aend_seen;
  int req_seen;
  bit win_open;
  int win_start_cycle;
  int windows_done;
  int max_overhead;
  int expect_order[$];
  int watchdog_limit;
  int reset_count;
  int reset_window;
  int reset_delay;

  function automatic metric_t [STATES-1:0] pack_vector(input int vec[STATES]);
    metric_t [STATES-1:0] packed_vec;
    for (int s = 0; s < STATES; s++) packed_vec[s] = metric_t'(vec[s]);
    return packed_vec;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d window %0d: %s", cycle, out_win, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endtask

  // Output order: sub-windows in turn, each from its last pair to its first
  task automatic open_window(input int w);
    int pairs;
    expect_order.delete();
    pairs = win_steps[w] / 2;
    for (int first = 0; first < pairs; first += SUBWIN_PAIRS) begin
      int last;
      last = (first + SUBWIN_PAIRS < pairs) ? first + SUBWIN_PAIRS - 1 : pairs - 1;
      for (int p = last; p >= first; p--) expect_order.push_back(p);
    end
    out_win         = w;
    out_seen        = 0;
    bstart_seen     = 0;
    aend_seen       = 0;
    req_seen        = 0;
    win_open        = 1'b1;
    win_start_cycle = cycle;
  endtask

  task automatic check_pair;
    int pair;
    int k;
    int got[6];
    int expected[6];
    pair = expect_order[out_seen];
    for (int step = 0; step < 2; step++) begin
      k = step_base[out_win] + 2 * pair + step;
      got = '{
          int'(out_addr[step]),
          int'(out_entry[step].ls),
          int'(out_entry[step].ext),
          int'(out_entry[step].hd),
          int'($signed(out_soft[step])),
          int'(out_flip[step])
      };
      expected = '{step_addr[k], step_ls[k], exp_ext[k], exp_hd[k], exp_soft[k], exp_flip[k]};
      if (got != expected)
        fail($sformatf(
             "step %0d: addr ls ext hd soft flip %p, expected %p", 2 * pair + step, got, expected));
    end
  endtask

  task automatic check_vector(input string what, input metric_t [STATES-1:0] got,
                              input int expected[STATES]);
    for (int s = 0; s < STATES; s++) begin
      if (int'(got[s]) != expected[s]) begin
        fail($sformatf("%s state %0d: %0d, expected %0d", what, s, got[s], expected[s]));
        break;
      end
    end
  endtask

  task automatic close_window;
    int pairs;
    int cycles;
    pairs  = win_steps[out_win] / 2;
    cycles = cycle - win_start_cycle + 1;
    if (out_seen != pairs) fail($sformatf("done after %0d of %0d pairs", out_seen, pairs));
    if (bstart_seen != subwindows(win_steps[out_win]))
      fail($sformatf("%0d beta start vectors", bstart_seen));
    if (aend_seen != 1) fail($sformatf("%0d alpha end vectors", aend_seen));
    if (en_percent == 100) begin
      $display("window %0d: S %0d, %0d cycles = S/2 + %0d", out_win, win_steps[out_win], cycles,
               cycles - pairs);
      if (cycles - pairs > max_overhead) max_overhead = cycles - pairs;
      if (cycles - pairs > LATENCY_MAX)
        fail($sformatf("window took S/2 + %0d cycles", cycles - pairs));
    end
    win_open = 1'b0;
    windows_done++;
  endtask

  function automatic metric_t [STATES-1:0] random_vector;
    metric_t [STATES-1:0] vec;
    for (int s = 0; s < STATES; s++) vec[s] = metric_t'($urandom);
    return vec;
  endfunction

  // Random values on every input that the engine must ignore
  task automatic drive_idle;
    for (int step = 0; step < 2; step++) begin
      in_ls[step]   <= llr_ch_t'($urandom);
      in_la[step]   <= ext_t'($urandom);
      in_lp[step]   <= llr_ch_t'($urandom);
      in_addr[step] <= K_W'($urandom);
    end
    in_hd    <= 2'($urandom);
    alpha0   <= random_vector();
    cfg_steps   <= K_W'($urandom);
    cfg_poly_fb <= POLY_W'($urandom);
    cfg_poly_ff <= POLY_W'($urandom);
    cfg_scale   <= SCALE_W'($urandom);
  endtask

  task automatic drive_pair(input int w, input int pair);
    int k;
    k = step_base[w] + 2 * pair;
    for (int step = 0; step < 2; step++) begin
      in_ls[step]   <= llr_ch_t'(step_ls[k+step]);
      in_la[step]   <= ext_t'(step_la[k+step]);
      in_lp[step]   <= llr_ch_t'(step_lp[k+step]);
      in_addr[step] <= K_W'(step_addr[k+step]);
      in_hd[step]   <= step_hd[k+step][0];
    end
    if (pair == 0) begin
      alpha0      <= pack_vector(win_alpha0[w]);
      cfg_steps   <= K_W'(win_steps[w]);
      cfg_poly_fb <= POLY_W'(win_fb[w]);
      cfg_poly_ff <= POLY_W'(win_ff[w]);
      cfg_scale   <= SCALE_W'(win_scale[w]);
    end else begin
      alpha0      <= random_vector();
      cfg_steps   <= K_W'($urandom);
      cfg_poly_fb <= POLY_W'($urandom);
      cfg_poly_ff <= POLY_W'($urandom);
      cfg_scale   <= SCALE_W'($urandom);
    end
  endtask

  // One clock edge: check what the engine did, then drive the next cycle
  task automatic clock_edge;
    cycle++;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle);

    // A reset in the middle of a window drops it, and it is fed again
    if (rst_n && win_open && out_win == reset_window &&
        cycle - win_start_cycle == reset_delay) begin
      $display("reset in window %0d after %0d cycles", out_win, reset_delay);
      reset_window = -1;
      reset_count  = 3;
      win_open     = 1'b0;
      feeding      = 1'b0;
      feed_win     = out_win;
      gap          = 0;
    end
    rst_n <= (reset_count == 0);
    if (reset_count > 0) reset_count--;

    if (rst_n && reset_count == 0) begin
      // Outputs of the cycle that ends here
      if (en && out_valid) begin
        if (!win_open || out_seen >= expect_order.size()) fail("unexpected output pair");
        else check_pair();
        out_seen++;
      end
      if (en && bstart_valid) begin
        if (int'(bstart_idx) != bstart_seen) fail($sformatf("beta start index %0d", bstart_idx));
        else
          check_vector($sformatf("beta start %0d", bstart_idx), bstart_vec,
                       exp_bstart[sub_base[out_win]+bstart_seen]);
        bstart_seen++;
      end
      if (en && aend_valid) begin
        check_vector("alpha end", aend_vec, win_aend[out_win]);
        aend_seen++;
      end

      // Backward start vector one cycle after its request
      if (en && bend_req) begin
        if (int'(bend_idx) != req_seen || req_seen >= subwindows(win_steps[out_win]))
          fail($sformatf("request for beta end %0d", bend_idx));
        else bend_vec <= pack_vector(sub_bend[sub_base[out_win]+req_seen]);
        req_seen++;
      end else begin
        bend_vec <= random_vector();
      end

      if (en && done) close_window();
      if (done && !out_valid) fail("done without an output pair");

      // Step pairs
      if (feeding && en) begin
        if (feed_pair == 0) open_window(feed_win);
        feed_pair++;
        if (feed_pair == win_steps[feed_win] / 2) begin
          feeding = 1'b0;
          feed_win++;
          gap = $urandom_range(3);
        end
      end
      if (!feeding && !win_open && feed_win < win_steps.size()) begin
        if (gap > 0) gap--;
        else begin
          feeding   = 1'b1;
          feed_pair = 0;
        end
      end
      start <= feeding && feed_pair == 0;
      if (feeding) drive_pair(feed_win, feed_pair);
      else drive_idle();
    end else begin
      start    <= 1'b0;
      bend_vec <= random_vector();
      drive_idle();
    end

    en <= ($urandom_range(99) < en_percent);
  endtask

  initial begin
    rst_n = 1'b0;
    forever begin
      @(posedge clk);
      clock_edge();
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    string path;
    int    seed;
    int    total_pairs;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<file> is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("en_percent=%d", en_percent)) en_percent = 100;
    if (!$value$plusargs("reset_window=%d", reset_window)) reset_window = -1;
    if (!$value$plusargs("reset_delay=%d", reset_delay)) reset_delay = 0;
    void'($urandom(seed));
    load_vectors(path);

    total_pairs = 0;
    foreach (win_steps[w]) total_pairs += win_steps[w] / 2 + 64;
    watchdog_limit = 1000 + total_pairs * 100 / en_percent * 2;
    $display("%s: %0d windows, seed %0d, en %0d%%", path, win_steps.size(), seed, en_percent);

    errors       = 0;
    cycle        = 0;
    feed_win     = 0;
    feed_pair    = 0;
    feeding      = 1'b0;
    gap          = 2;
    win_open     = 1'b0;
    windows_done = 0;
    max_overhead = 0;
    reset_count  = 5;

    wait (windows_done == win_steps.size());
    repeat (10) @(posedge clk);
    if (busy) fail("busy after the last window");

    if (have_spread) begin
      $display("bound checker: max metric spread %0d, max candidate spread %0d (model %0d, %0d)",
               dut.u_chk.max_metric_spread, dut.u_chk.max_cand_spread, exp_metric_spread,
               exp_cand_spread);
      if (dut.u_chk.max_metric_spread != exp_metric_spread ||
          dut.u_chk.max_cand_spread != exp_cand_spread)
        fail("bound checker maxima differ from the vector file");
    end
    if (en_percent == 100) $display("largest overhead: S/2 + %0d cycles", max_overhead);

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d windows, %0d cycles", windows_done, cycle);
    $finish;
  end

endmodule
