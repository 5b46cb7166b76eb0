// =============================================================================
// ptd_array_tb.sv : decode stage testbench against the reference model
// =============================================================================

module ptd_array_tb;
  import ptd_pkg::*;

  localparam int unsigned HD_WORD_W = 64;

  // Cycles from the last write to the next half_start: two for the write to
  // land and one for the registered start. A job change may add 16 to the one
  // cycle from done to the next start. A half-iteration may take K/(2M) + 32.
  localparam int TAIL_BUDGET = 3;
  localparam int CHANGE_BUDGET = 16;
  localparam int HALF_BUDGET = 32;

  // ===========================================================================
  // Clock, reset and run options
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  int          cycle;
  int          watchdog_limit;
  int          errors;
  string       path;
  int          seed;
  int          rd_percent;
  int          wr_percent;
  int          out_percent;
  int          agu_percent;
  int          rd_latency;
  int          budget_check;
  int          trace;
  logic  [1:0] half_busy;
  logic        agu_shadow;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > watchdog_limit) begin
        $display("FAIL: watchdog after %0d cycles (control %0d, array %0d, beats %0d of %0d)",
                 cycle, u_iter_ctrl.state, u_siso_array.state, u_siso_array.pairs_taken,
                 u_siso_array.pairs);
        $display("shadow %0d ready %0d crc busy %0d out %0d halves %b job_in %0d/%0d",
                 u_iter_ctrl.shadow_valid, u_iter_ctrl.shadow_ready, u_iter_ctrl.crc_busy,
                 u_iter_ctrl.out_valid, half_busy, job_in.valid, job_in.ready);
        $fatal(1, "watchdog");
      end
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_half_if half ();
  ptd_siso_ctl_if siso ();
  ptd_hd_rd_if crc_rd ();
  ptd_llr_rd_if llr ();
  ptd_ext_rd_if ext_rd ();
  ptd_ext_wr_if ext_wr ();

  logic set_release;
  logic set_release_set;

  ptd_iter_ctrl u_iter_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_in         (job_in.dst),
      .job_out        (job_out.src),
      .half           (half.ctrl),
      .siso           (siso.ctrl),
      .crc_rd         (crc_rd.reader),
      .set_release    (set_release),
      .set_release_set(set_release_set),
      .wb_note        (1'b0),
      .wb_note_err    (1'b0),
      .wb_note_resp   (2'b00)
  );

  ptd_siso_array u_siso_array (
      .clk   (clk),
      .rst_n (rst_n),
      .half  (half.unit),
      .ctl   (siso.array),
      .llr   (llr.decode),
      .ext_rd(ext_rd.dst),
      .ext_wr(ext_wr.src)
  );

  // ===========================================================================
  // Cases
  // ===========================================================================
  // The cases are kept in a class because they carry arrays of any length.
  // Class members are reported as unused by the linter, so that check is off.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class job_case;
    int index;
    int status;
    int k;
    int windows;
    int memory;
    int poly_fb;
    int poly_ff;
    int dec_shift;
    int half_limit;
    int min_half;
    int stab_en;
    int crc_len;
    int crc_poly;
    int scale[HALF_MAX];
    int pi[];
    int stored[];
    int half_used;
    int crc_pass;
    int stop_reason;
    int flips;
    int hd[];
    int soft_llr[];
    int ch_half;
    job_t token;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  job_case cases[$];
  job_case decode_order[$];
  job_case active;

  function automatic int read_int(int fd);
    int value;
    int code;
    code = $fscanf(fd, "%d", value);
    if (code != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  task automatic expect_tag(int fd, string name);
    string tag;
    int    code;
    code = $fscanf(fd, "%s", tag);
    if ((code != 1) || (tag != name))
      $fatal(1, "expected %s in the vector file, found %s", name, tag);
  endtask

  task automatic read_cases(string file);
    int fd;
    int count;
    fd = $fopen(file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file);
    expect_tag(fd, "jobs");
    count = read_int(fd);
    for (int n = 0; n < count; n++) begin
      job_case c;
      int ncb;
      c = new();
      expect_tag(fd, "job");
      c.index      = read_int(fd);
      c.status     = read_int(fd);
      c.k          = read_int(fd);
      c.windows    = read_int(fd);
      c.memory     = read_int(fd);
      c.poly_fb    = read_int(fd);
      c.poly_ff    = read_int(fd);
      c.dec_shift  = read_int(fd);
      c.half_limit = read_int(fd);
      c.min_half   = read_int(fd);
      c.stab_en    = read_int(fd);
      c.crc_len    = read_int(fd);
      c.crc_poly   = read_int(fd);
      expect_tag(fd, "scale");
      for (int h = 0; h < HALF_MAX; h++) c.scale[h] = read_int(fd);
      if (c.status == 0) begin
        ncb        = 3 * c.k + 4 * c.memory;
        c.pi       = new[c.k];
        c.stored   = new[ncb];
        c.hd       = new[c.k];
        c.soft_llr = new[c.k];
        expect_tag(fd, "pi");
        for (int i = 0; i < c.k; i++) c.pi[i] = read_int(fd);
        expect_tag(fd, "stored");
        for (int i = 0; i < ncb; i++) c.stored[i] = read_int(fd);
        expect_tag(fd, "expect");
        c.half_used   = read_int(fd);
        c.crc_pass    = read_int(fd);
        c.stop_reason = read_int(fd);
        c.flips       = read_int(fd);
        expect_tag(fd, "hd");
        for (int i = 0; i < c.k; i++) c.hd[i] = read_int(fd);
        expect_tag(fd, "soft");
        for (int i = 0; i < c.k; i++) c.soft_llr[i] = read_int(fd);
      end
      cases.push_back(c);
    end
    $fclose(fd);
  endtask

  function automatic job_t make_token(job_case c);
    job_t token;
    token            = '0;
    token.ring       = RING_DEC;
    token.ring_index = ring_idx_t'(c.index);
    token.tag        = $urandom();
    token.op         = OP_DECODE;
    token.k          = k_t'(c.k);
    token.windows    = WIN_COUNT_W'(c.windows);
    token.memory     = 2'(c.memory);
    token.poly_fb    = POLY_W'(c.poly_fb);
    token.poly_ff    = POLY_W'(c.poly_ff);
    token.dec_shift  = 2'(c.dec_shift);
    token.half_limit = HALF_W'(c.half_limit);
    token.min_half   = HALF_W'(c.min_half);
    token.stab_en    = c.stab_en[0];
    token.crc_len    = CRC_LEN_W'(c.crc_len);
    token.crc_poly   = CRC_W'(c.crc_poly);
    for (int h = 0; h < HALF_MAX; h++) token.scale[h] = SCALE_W'(c.scale[h]);
    token.in_addr  = addr_t'({$urandom(), $urandom()});
    token.out_addr = addr_t'({$urandom(), $urandom()});
    token.status   = status_e'(c.status);
    if (c.status != 0) token.err_field = 8'($urandom_range(1, 19));
    token.setup_held = holds_setup(c);
    token.ch_half = 1'(c.ch_half);
    return token;
  endfunction

  // ===========================================================================
  // Channel store
  // ===========================================================================
  logic [CH_DATA_W-1:0]                ch_mem    [2] [CH_BANKS][CH_ROWS];
  logic [TAIL_LLRS-1:0][ LLR_IN_W-1:0] tail_mem  [2];
  logic [ CH_BANKS-1:0][CH_DATA_W-1:0] ch_data_q;
  logic [TAIL_LLRS-1:0][ LLR_IN_W-1:0] tail_q;

  // Tail one cycle after the half, as in the store
  always_ff @(posedge clk) begin
    for (int b = 0; b < CH_BANKS; b++) begin
      if (llr.re[b]) ch_data_q[b] <= ch_mem[llr.half][b][llr.row[b]];
    end
    tail_q <= tail_mem[llr.half];
  end

  assign llr.data = ch_data_q;
  assign llr.tail = tail_q;

  task automatic load_half(job_case c, logic h);
    int steps;
    int subwins;
    int m;
    steps   = c.k / c.windows;
    subwins = (steps + 31) / 32;
    m       = c.memory;
    for (int w = 0; w < c.windows; w++) begin
      for (int n = 0; n < subwins; n++) begin
        for (int field = 0; field < CH_FIELDS; field++) begin
          logic [CH_DATA_W-1:0] data;
          logic [CH_BANK_W-1:0] bank;
          logic [ CH_ROW_W-1:0] row;
          bank = ch_bank_of(ENGINE_W'(w), WIN_COUNT_W'(c.windows), 8'(n));
          row  = ch_row_of(ch_field_e'(field), 8'(n));
          for (int i = 0; i < CH_STEPS_ROW; i++) begin
            int step;
            int q;
            step = 32 * n + i;
            q    = w * steps + step;
            if (field == 1) q = c.k + 2 * m + 2 * q;
            if (field == 2) q = c.k + 2 * m + 2 * q + 1;
            if (step < steps) data[i*8+:8] = 8'(c.stored[q]);
            else data[i*8+:8] = 8'($urandom());
          end
          ch_mem[h][bank][row] = data;
        end
      end
    end
    for (int i = 0; i < TAIL_LLRS; i++) tail_mem[h][i] = 8'($urandom());
    for (int i = 0; i < 2 * m; i++) begin
      tail_mem[h][i]     = 8'(c.stored[c.k+i]);
      tail_mem[h][2*m+i] = 8'(c.stored[3*c.k+2*m+i]);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && llr.release_half) begin
        if (!half_busy[llr.half]) begin
          $display("FAIL: release of free channel half %0d", llr.half);
          errors++;
        end
        half_busy[llr.half] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Job source
  // ===========================================================================
  // Good jobs and jobs that fail in the load stage have passed the interleaver
  // set-up, which holds one job at a time
  function automatic logic holds_setup(input job_case c);
    return (c.status == 0) || (c.status == int'(ST_DMA_ERR));
  endfunction

  // A token stays on job_in until taken. Between tokens valid drops only when
  // the next one is held back, so job_in never sees two updates in one cycle.
  task automatic send_jobs();
    int preferred;
    preferred = 0;
    job_in.valid <= 1'b0;
    job_in.job   <= '0;
    foreach (cases[n]) begin
      job_case c;
      int      delay;
      logic    setup;
      c     = cases[n];
      delay = $urandom_range(0, 20);
      setup = holds_setup(c);
      if ((delay != 0) || ((c.status == 0) && (half_busy == 2'b11)) || (setup && agu_shadow)) begin
        job_in.valid <= 1'b0;
        job_in.job   <= job_t'({$urandom(), $urandom(), $urandom()});
        repeat (delay) @(posedge clk);
        if (c.status == 0) begin
          while (half_busy == 2'b11) @(posedge clk);
        end
        if (setup) begin
          while (agu_shadow) @(posedge clk);
        end
      end
      if (trace != 0) $display("%0d: sending job %0d, halves %b", cycle, c.index, half_busy);
      if (c.status == 0) begin
        c.ch_half = half_busy[preferred] ? 1 - preferred : preferred;
        preferred = 1 - c.ch_half;
        load_half(c, c.ch_half[0]);
        half_busy[c.ch_half] = 1'b1;
        decode_order.push_back(c);
      end else begin
        c.ch_half = $urandom_range(0, 1);
      end
      if (setup) agu_shadow = 1'b1;
      c.token = make_token(c);
      job_in.valid <= 1'b1;
      job_in.job   <= c.token;
      do @(posedge clk); while (!job_in.ready);
    end
    job_in.valid <= 1'b0;
  endtask

  // ===========================================================================
  // Interleaver and extrinsic store
  // ===========================================================================
  ext_entry_t       ext_mem            [K_MAX];
  logic             hd_mem             [    2] [K_MAX];
  logic       [7:0] soft_mem           [    2] [K_MAX];

  int               beat_index;
  int               beat_total;
  int               beat_wait;
  int               stream_steps;
  logic             streaming;
  logic             stream_constituent;
  logic             write_set;
  int               write_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || half.job_switch) begin
      streaming    <= 1'b0;
      ext_rd.valid <= 1'b0;
    end else if (half.half_start) begin
      streaming          <= 1'b1;
      stream_constituent <= half.constituent;
      beat_index         <= 0;
      beat_total         <= active.k / active.windows / 2;
      stream_steps       <= active.k / active.windows;
      beat_wait          <= rd_latency - 2;
      ext_rd.valid       <= 1'b0;
    end else begin
      logic taken;
      int   next;
      taken = ext_rd.valid && ext_rd.ready;
      next  = beat_index + (taken ? 1 : 0);
      beat_index <= next;
      if (beat_wait > 0) beat_wait <= beat_wait - 1;
      if (streaming && (next < beat_total) && (beat_wait == 0) && (!ext_rd.valid || taken) &&
          ($urandom_range(
              0, 99
          ) < rd_percent)) begin
        ext_rd.valid <= 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          int window;
          int step;
          k_t address;
          window = lane / 2;
          step   = window * stream_steps + 2 * next + lane % 2;
          if (window < active.windows) begin
            address = k_t'(stream_constituent ? active.pi[step] : step);
            ext_rd.addr[lane]  <= address;
            ext_rd.entry[lane] <= ext_mem[address];
          end else begin
            ext_rd.addr[lane]  <= K_W'($urandom());
            ext_rd.entry[lane] <= ext_entry_t'($urandom());
          end
        end
      end else if (taken) begin
        ext_rd.valid <= 1'b0;
      end
      if (next >= beat_total) streaming <= 1'b0;
    end
  end

  // Plain always, because the initial block fills the same memories
  always @(posedge clk) begin
    if (!rst_n) begin
      ext_wr.ready  <= 1'b1;
      write_pending <= 0;
      write_set     <= 1'b0;
    end else begin
      ext_wr.ready <= ($urandom_range(0, 99) < wr_percent);
      if (half.half_start) write_set <= half.hd_set;
      if (ext_wr.ready && (ext_wr.valid != '0)) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (ext_wr.valid[lane]) begin
            ext_mem[ext_wr.addr[lane]]             <= ext_wr.entry[lane];
            hd_mem[write_set][ext_wr.addr[lane]]   <= ext_wr.entry[lane].hd;
            soft_mem[write_set][ext_wr.addr[lane]] <= ext_wr.soft_llr[lane];
          end
        end
        write_pending <= (wr_percent == 100) ? 1 : 1 + $urandom_range(0, 2);
      end else if (write_pending > 0) begin
        write_pending <= write_pending - 1;
      end
    end
  end

  assign ext_wr.idle = (write_pending == 0);

  always_ff @(posedge clk) begin
    if (crc_rd.re) begin
      for (int i = 0; i < HD_WORD_W; i++)
      crc_rd.data[i] <= hd_mem[crc_rd.set][HD_WORD_W*crc_rd.word+i];
    end
  end

  // Interleaver set-up, taken by send_jobs as it offers a token that holds
  // one, and freed by a job switch or a drop. The set is blocking and the
  // clear is not, so send_jobs never sees a stale free set-up.
  logic agu_prepared;

  always_ff @(posedge clk) begin
    if (!rst_n) agu_prepared <= 1'b0;
    else agu_prepared <= ($urandom_range(0, 99) < agu_percent);
  end

  always @(posedge clk) begin
    if (!rst_n || half.job_switch || half.job_drop) agu_shadow <= 1'b0;
  end

  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) half.job_drop |-> agu_shadow)
  else $error("FAIL: job_drop with no set-up held");

  assign half.agu_ready = agu_shadow && agu_prepared;

  // Each switch moves the next loaded job into the array
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && half.job_switch) begin
        if (decode_order.size() == 0) begin
          $display("FAIL: job switch with no loaded job");
          errors++;
        end else begin
          active = decode_order.pop_front();
          if (siso.ch_half != 1'(active.ch_half)) begin
            $display("FAIL: job %0d switched in from half %0d", active.index, siso.ch_half);
            errors++;
          end
        end
      end
    end
  end

  // Event trace for debugging (+trace)
  always_ff @(posedge clk) begin
    if ((trace != 0) && rst_n) begin
      if (half.job_switch) $display("%0d: job switch", cycle);
      if (half.half_start) $display("%0d: half %0d start", cycle, half.half_index);
      if (siso.done) $display("%0d: half done, flips %0d", cycle, siso.flips);
      if (siso.abandon) $display("%0d: abandon", cycle);
      if (llr.release_half) $display("%0d: release half %0d", cycle, llr.half);
      if (job_in.valid && job_in.ready) $display("%0d: job %0d in", cycle, job_in.job.ring_index);
      if (job_out.valid && job_out.ready)
        $display("%0d: job %0d out", cycle, job_out.job.ring_index);
      if (set_release) $display("%0d: set %0d released", cycle, set_release_set);
      if (trace > 1)
        $display(
            "%0d: in %0d/%0d idx %0d shadow %0d state %0d",
            cycle,
            job_in.valid,
            job_in.ready,
            job_in.job.ring_index,
            u_iter_ctrl.shadow_valid,
            u_iter_ctrl.state
        );
    end
  end

  // ===========================================================================
  // Cycle budget
  // ===========================================================================
  // A half-iteration is split into the wait for its first beat, the engine
  // span from the first beat to the last write, and the tail from the last
  // write to the next start. A job change is timed from done, and only when
  // the next job was already waiting.
  int   half_started;
  int   first_beat;
  int   last_write;
  int   half_pairs;
  int   worst_wait;
  int   worst_engine;
  int   worst_tail;
  int   worst_period;
  int   worst_change;
  int   halves_timed;
  logic beat_seen;
  logic after_done;
  logic job_change;
  logic next_waiting;
  logic set_wait;
  int   done_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worst_wait   <= 0;
      worst_engine <= 0;
      worst_tail   <= 0;
      worst_period <= 0;
      worst_change <= 0;
      halves_timed <= 0;
      beat_seen    <= 1'b0;
      after_done   <= 1'b0;
      job_change   <= 1'b0;
      next_waiting <= 1'b0;
      set_wait     <= 1'b0;
    end else begin
      // A wait for a reserved set or for the final CRC check is not counted
      if ((u_iter_ctrl.state == u_iter_ctrl.CTRL_START) &&
          u_iter_ctrl.reserved[u_iter_ctrl.half_now[0]]) begin
        set_wait <= 1'b1;
      end
      if (u_iter_ctrl.state == u_iter_ctrl.CTRL_CHECK) set_wait <= 1'b1;
      if (half.half_start) begin
        if (after_done && !job_change && !set_wait) begin
          halves_timed <= halves_timed + 1;
          if (cycle - last_write > worst_tail) worst_tail <= cycle - last_write;
          if (cycle - half_started - half_pairs > worst_period) begin
            worst_period <= cycle - half_started - half_pairs;
          end
        end
        if (after_done && job_change && next_waiting && !set_wait &&
            (cycle - done_cycle > worst_change)) begin
          worst_change <= cycle - done_cycle;
        end
        half_started <= cycle;
        half_pairs   <= active.k / active.windows / 2;
        beat_seen    <= 1'b0;
        after_done   <= 1'b0;
        job_change   <= 1'b0;
        set_wait     <= 1'b0;
      end
      if (ext_rd.valid && ext_rd.ready && !beat_seen) begin
        beat_seen  <= 1'b1;
        first_beat <= cycle;
        if (cycle - half_started > worst_wait) worst_wait <= cycle - half_started;
      end
      if ((ext_wr.valid != '0) && ext_wr.ready) last_write <= cycle;
      if (siso.done) begin
        after_done <= 1'b1;
        done_cycle <= cycle;
        next_waiting <= u_iter_ctrl.shadow_valid && u_iter_ctrl.shadow_ready &&
                        (u_iter_ctrl.shadow.status == ST_OK);
        if (last_write - first_beat + 1 - half_pairs > worst_engine) begin
          worst_engine <= last_write - first_beat + 1 - half_pairs;
        end
      end
      if (half.job_switch) job_change <= 1'b1;
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================
  job_t leaving[$];

  always_ff @(posedge clk) begin
    if (!rst_n) job_out.ready <= 1'b0;
    else job_out.ready <= ($urandom_range(0, 99) < out_percent);
    if (rst_n && job_out.valid && job_out.ready) leaving.push_back(job_out.job);
  end

  task automatic check_token(job_t token, job_case c);
    job_t expected;
    if (token.ring_index != ring_idx_t'(c.index)) begin
      $display("FAIL: token %0d left where %0d was due", token.ring_index, c.index);
      errors++;
      return;
    end
    if (c.status != 0) begin
      if (token != c.token) begin
        $display("FAIL: failed token %0d changed in the decode stage", c.index);
        errors++;
      end
      return;
    end

    expected                   = c.token;
    expected.hd_set            = 1'((c.half_used - 1) % 2);
    expected.stats.half_used   = HALF_W'(c.half_used);
    expected.stats.crc_checked = (c.crc_len != 0);
    expected.stats.crc_pass    = c.crc_pass[0];
    expected.stats.stop_reason = stop_e'(c.stop_reason);
    expected.stats.flips       = FLIPS_W'(c.flips);
    if (token != expected) begin
      $display("FAIL: job %0d stats used %0d/%0d pass %0d/%0d reason %0d/%0d flips %0d/%0d set %0d",
               c.index, token.stats.half_used, c.half_used, token.stats.crc_pass, c.crc_pass,
               token.stats.stop_reason, c.stop_reason, token.stats.flips, c.flips, token.hd_set);
      errors++;
    end

    begin
      int hd_errors;
      int soft_errors;
      hd_errors   = 0;
      soft_errors = 0;
      for (int i = 0; i < c.k; i++) begin
        if (hd_mem[token.hd_set][i] != c.hd[i][0]) hd_errors++;
        if (int'($signed(soft_mem[token.hd_set][i])) != c.soft_llr[i]) soft_errors++;
      end
      if ((hd_errors != 0) || (soft_errors != 0)) begin
        $display("FAIL: job %0d (K %0d M %0d) has %0d decision and %0d soft mismatches", c.index,
                 c.k, c.windows, hd_errors, soft_errors);
        errors++;
      end else begin
        $display("job %0d: K %0d M %0d used %0d reason %0d crc %0d flips %0d matches the model",
                 c.index, c.k, c.windows, c.half_used, c.stop_reason, c.crc_pass, c.flips);
      end
    end
  endtask

  task automatic drain_outputs();
    set_release     <= 1'b0;
    set_release_set <= 1'b0;
    foreach (cases[n]) begin
      job_t token;
      while (leaving.size() == 0) @(posedge clk);
      token = leaving.pop_front();
      if (out_percent != 100) repeat ($urandom_range(0, 60)) @(posedge clk);
      check_token(token, cases[n]);
      if (token.status == ST_OK) begin
        set_release     <= 1'b1;
        set_release_set <= token.hd_set;
        @(posedge clk);
        set_release <= 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    int total;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<file> is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rd_percent=%d", rd_percent)) rd_percent = 100;
    if (!$value$plusargs("wr_percent=%d", wr_percent)) wr_percent = 100;
    if (!$value$plusargs("out_percent=%d", out_percent)) out_percent = 100;
    if (!$value$plusargs("agu_percent=%d", agu_percent)) agu_percent = 100;
    if (!$value$plusargs("rd_latency=%d", rd_latency)) rd_latency = 4;
    if (rd_latency < 2) $fatal(1, "+rd_latency=%0d, the earliest beat is 2", rd_latency);
    if (!$value$plusargs("budget=%d", budget_check)) budget_check = 0;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    void'($urandom(seed));

    errors    = 0;
    half_busy = '0;
    agu_shadow = 1'b0;
    for (int a = 0; a < K_MAX; a++) begin
      ext_mem[a]     = ext_entry_t'($urandom());
      hd_mem[0][a]   = 1'($urandom());
      hd_mem[1][a]   = 1'($urandom());
      soft_mem[0][a] = 8'($urandom());
      soft_mem[1][a] = 8'($urandom());
    end

    read_cases(path);
    total = 20000;
    foreach (cases[n]) total += cases[n].half_limit * (cases[n].k / 2 + 200);
    watchdog_limit = total * 100 / ((rd_percent < wr_percent) ? rd_percent : wr_percent) * 3;

    rst_n = 1'b0;
    repeat ($urandom_range(3, 8)) @(posedge clk);
    rst_n <= 1'b1;

    fork
      send_jobs();
      drain_outputs();
    join

    repeat (20) @(posedge clk);
    if (decode_order.size() != 0) begin
      $display("FAIL: %0d loaded jobs never decoded", decode_order.size());
      errors++;
    end
    if (agu_shadow) begin
      $display("FAIL: interleaver set-up never freed");
      errors++;
    end
    if (half_busy != '0) begin
      $display("FAIL: channel halves %b never released", half_busy);
      errors++;
    end
    $display(
        "budget: half-iteration S/2 + %0d (first beat %0d, engine S/2 + %0d, tail %0d, %0d timed), job change %0d",
        worst_period, worst_wait, worst_engine, worst_tail, halves_timed, worst_change);
    if (budget_check != 0) begin
      if (halves_timed == 0) begin
        $display("FAIL: no half-iteration followed another one, nothing was timed");
        errors++;
      end
      if (worst_period > HALF_BUDGET) begin
        $display("FAIL: half-iteration took S/2 + %0d cycles, above S/2 + %0d", worst_period,
                 HALF_BUDGET);
        errors++;
      end
      if (worst_wait > rd_latency) begin
        $display(
            "FAIL: first beat taken %0d cycles after the start, the source offered it after %0d",
            worst_wait, rd_latency);
        errors++;
      end
      if (worst_tail > TAIL_BUDGET) begin
        $display("FAIL: %0d cycles from the last write to the next start, above %0d", worst_tail,
                 TAIL_BUDGET);
        errors++;
      end
      if (worst_change > CHANGE_BUDGET + 1) begin
        $display("FAIL: job change took %0d cycles after done, above %0d", worst_change,
                 CHANGE_BUDGET + 1);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS array %s: %0d jobs in %0d cycles", path, cases.size(), cycle);
    $finish;
  end

endmodule
