// =============================================================================
// ptd_derm_tb.sv : de-rate-matcher and channel store testbench
// =============================================================================

module ptd_derm_tb
  import ptd_pkg::*;
  import ptd_derm_tb_pkg::*;
#(
    parameter bit HARQ_EN = 1'b1
);

  localparam int unsigned WATCHDOG = 200_000;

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
  ptd_dma_rd_if in_rd ();
  ptd_dma_rd_if harq_rd ();
  ptd_dma_wr_if harq_wr ();
  ptd_llr_wr_if llr ();
  ptd_llr_rd_if dec ();

  logic       wb_note;
  logic       wb_note_err;
  logic [1:0] wb_note_resp;

  ptd_derm #(
      .HARQ_EN(HARQ_EN)
  ) u_derm (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_in      (job_in.dst),
      .job_out     (job_out.src),
      .in_rd       (in_rd.client),
      .harq_rd     (harq_rd.client),
      .harq_wr     (harq_wr.client),
      .llr         (llr.load),
      .wb_note     (wb_note),
      .wb_note_err (wb_note_err),
      .wb_note_resp(wb_note_resp)
  );

  ptd_llr_store u_store (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (llr.store),
      .decode(dec.store)
  );

  ptd_derm_tb_rd #(
      .CLIENT(CLIENT_IN)
  ) u_in_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (in_rd.dma)
  );

  ptd_derm_tb_rd #(
      .CLIENT(CLIENT_HARQ)
  ) u_harq_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (harq_rd.dma)
  );

  ptd_derm_tb_wr u_wb_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (harq_wr.dma)
  );

  // ===========================================================================
  // Job list
  // ===========================================================================
  typedef struct {
    string           name;
    int              k;
    int              windows;
    int              memory;
    int              k0;
    int              e;
    logic [31:0]     mask;
    int              period;
    int              shift;
    int              harq;
    int              status;
    int              harq_init;
    longint unsigned in_addr;
    longint unsigned harq_addr;
    int              err;
    int              err_beat;
    int              err_resp;
    int              exp_status;
    int              exp_err;
    int              exp_state;
    int              perf;
    int              hold;
    int              ncb;
    int              llr_base;
    int              old_base;
    int              exp_base;
  } job_desc_t;

  localparam int ERR_INPUT = 1;
  localparam int ERR_HARQ_RD = 2;
  localparam int ERR_HARQ_WR = 3;
  localparam int ERR_HARQ_RD_SECOND = 4;

  job_desc_t jobs[$];
  logic [7:0] llr_bytes[$];
  logic [7:0] old_bytes[$];
  logic [7:0] exp_bytes[$];

  task automatic read_bytes(input int fd, input int count, inout logic [7:0] store[$]);
    string label;
    logic [7:0] value;
    void'($fscanf(fd, "%s", label));
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        $display("FAIL derm: short byte list after %s", label);
        $fatal(1);
      end
      store.push_back(8'(value));
    end
  endtask

  task automatic read_cases(input string path);
    int fd;
    int count;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL derm: cannot open %s", path);
      $fatal(1);
    end
    void'($fscanf(fd, "%s %d", word, count));
    if (word != "jobs") begin
      $display("FAIL derm: %s is not a job list", path);
      $fatal(1);
    end
    for (int j = 0; j < count; j++) begin
      job_desc_t d;
      void'($fscanf(fd, "%s %s", word, d.name));
      if (word != "job") begin
        $display("FAIL derm: job %0d of %s is malformed", j, path);
        $fatal(1);
      end
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          d.k,
          d.windows,
          d.memory,
          d.k0,
          d.e,
          d.mask,
          d.period,
          d.shift,
          d.harq,
          d.status,
          d.harq_init
      ));
      void'($fscanf(fd, "%h %h", d.in_addr, d.harq_addr));
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          d.err,
          d.err_beat,
          d.err_resp,
          d.exp_status,
          d.exp_err,
          d.exp_state,
          d.perf,
          d.hold,
          d.ncb
      ));
      d.llr_base = llr_bytes.size();
      d.old_base = old_bytes.size();
      d.exp_base = exp_bytes.size();
      if (!HARQ_EN && d.harq != 0 && d.status == 0) begin
        $display("FAIL derm: job %s needs HARQ, which this build leaves out", d.name);
        $fatal(1);
      end
      read_bytes(fd, d.e, llr_bytes);
      read_bytes(fd, d.ncb, old_bytes);
      read_bytes(fd, d.ncb, exp_bytes);
      jobs.push_back(d);
    end
    $fclose(fd);
  endtask

  function automatic job_t make_token(input job_desc_t d, input int index);
    job_t token;
    token              = '0;
    token.ring         = RING_DEC;
    token.ring_index   = ring_idx_t'(index);
    token.tag          = 32'hD000_0000 + 32'(index);
    token.op           = OP_DECODE;
    token.k            = k_t'(d.k);
    token.windows      = 4'(d.windows);
    token.memory       = 2'(d.memory);
    token.poly_fb      = 4'hB;
    token.poly_ff      = 4'hD;
    token.e            = 16'(d.e);
    token.k0           = ncb_t'(d.k0);
    token.punct_mask   = d.mask;
    token.punct_period = 6'(d.period);
    token.in_shift     = 3'(d.shift);
    token.dec_shift    = 2'(index);
    token.harq_mode    = harq_mode_e'(d.harq);
    token.half_limit   = 6'd8;
    token.in_addr      = addr_t'(d.in_addr);
    token.harq_addr    = addr_t'(d.harq_addr);
    token.out_addr     = addr_t'(64'h7000_0000 + 64'(index));
    token.status       = status_e'(d.status);
    token.err_field    = (d.status != 0) ? 8'd9 : 8'd0;
    token.harq_state   = (d.status != 0) ? HARQ_UNDEFINED : HARQ_UNCHANGED;
    token.hd_set       = index[0];
    return token;
  endfunction

  // ===========================================================================
  // Cycle count, perf monitor and watchdog
  // ===========================================================================
  longint unsigned cycle;
  longint unsigned progress;
  int accepted;
  int first_beat[int];
  int loaded_at[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle    = 0;
      progress = 0;
      accepted = 0;
    end else begin
      cycle++;
      if (job_in.valid && job_in.ready) begin
        accepted++;
      end
      if (in_rd.data_valid && in_rd.data_ready && !first_beat.exists(accepted - 1)) begin
        first_beat[accepted-1] = int'(cycle);
      end
      if (llr.loaded) begin
        loaded_at[accepted-1] = int'(cycle);
      end
      if (cycle - progress > longint'(WATCHDOG)) begin
        $display("FAIL derm: watchdog, no job finished for %0d cycles", WATCHDOG);
        $fatal(1);
      end
    end
  end

  // ===========================================================================
  // Producer
  // ===========================================================================
  task automatic preload(input job_desc_t d);
    for (int i = 0; i < d.e; i++) begin
      mem_write(d.in_addr + longint'(i), llr_bytes[d.llr_base+i]);
    end
    if (d.harq_init != 0) begin
      for (int i = 0; i < d.ncb; i++) begin
        mem_write(d.harq_addr + longint'(i), old_bytes[d.old_base+i]);
      end
    end
    unique case (d.err)
      ERR_INPUT: begin
        read_faults[CLIENT_IN].push_back('{d.in_addr, d.in_addr + 1, d.err_beat, 2'(d.err_resp)});
      end
      ERR_HARQ_RD: begin
        read_faults[CLIENT_HARQ].push_back('{d.harq_addr, d.harq_addr + longint'(d.ncb), d.err_beat,
                                           2'(d.err_resp)});
      end
      ERR_HARQ_RD_SECOND: begin
        read_faults[CLIENT_HARQ].push_back('{d.harq_addr, d.harq_addr + 1, d.err_beat,
                                           2'(d.err_resp)});
      end
      ERR_HARQ_WR: begin
        write_faults.push_back('{d.harq_addr, d.harq_addr + longint'(d.ncb), 0, 2'(d.err_resp)});
      end
      default: ;
    endcase
  endtask

  // Procedural threads resume after the edge has updated the design, so they
  // sample on the falling edge and drive for the next rising edge.
  task automatic produce();
    for (int j = 0; j < jobs.size(); j++) begin
      repeat ($urandom % 4) @(negedge clk);
      @(negedge clk);
      preload(jobs[j]);
      job_in.valid <= 1'b1;
      job_in.job   <= make_token(jobs[j], j);
      while (!job_in.ready) begin
        @(negedge clk);
      end
      @(posedge clk);
      job_in.valid <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Consumer and checks
  // ===========================================================================
  int unsigned expected_writes[longint unsigned];

  task automatic read_row(input logic half, input int bank, input logic [CH_ROW_W-1:0] row,
                          output logic [CH_DATA_W-1:0] data);
    @(negedge clk);
    dec.half      <= half;
    dec.re        <= CH_BANKS'(1) << bank;
    dec.row[bank] <= row;
    @(posedge clk);
    dec.re <= '0;
    @(negedge clk);
    data = dec.data[bank];
  endtask

  // The channel store holds A(q) in rows of 32 steps per field and sub-window
  task automatic check_store(input job_desc_t d, input logic half);
    int span;
    int subwins;
    int mismatches;
    mismatches = 0;
    span = d.k / d.windows;
    subwins = (span + 31) / 32;
    for (int w = 0; w < d.windows; w++) begin
      for (int n = 0; n < subwins; n++) begin
        int steps;
        int bank;
        steps = (span - 32 * n > 32) ? 32 : span - 32 * n;
        bank  = w * 8 / d.windows + n / 24;
        for (int field = 0; field < 3; field++) begin
          logic [CH_DATA_W-1:0] data;
          read_row(half, bank, CH_ROW_W'(field * 24 + n % 24), data);
          for (int i = 0; i < steps; i++) begin
            int step;
            int q;
            step = w * span + 32 * n + i;
            q = (field == 0) ? step : d.k + 2 * d.memory + 2 * step + field - 1;
            if (data[8*i+:8] !== exp_bytes[d.exp_base+q]) begin
              mismatches++;
              if (mismatches <= 5) begin
                fail($sformatf(
                     "%s: A(%0d) field %0d w %0d n %0d lane %0d is %0d, model %0d",
                     d.name,
                     q,
                     field,
                     w,
                     n,
                     i,
                     $signed(
                         data[8*i+:8]
                     ),
                     $signed(
                         exp_bytes[d.exp_base+q]
                     )
                     ));
              end
            end
          end
        end
      end
    end

    // tail LLRs
    for (int i = 0; i < 2 * d.memory; i++) begin
      int q_sys;
      int q_par;
      q_sys = d.k + i;
      q_par = 3 * d.k + 2 * d.memory + i;
      if (dec.tail[i] !== exp_bytes[d.exp_base+q_sys]) begin
        mismatches++;
        fail($sformatf(
             "%s: tail A(%0d) is %0d, model %0d",
             d.name,
             q_sys,
             $signed(
                 dec.tail[i]
             ),
             $signed(
                 exp_bytes[d.exp_base+q_sys]
             )
             ));
      end
      if (dec.tail[2*d.memory+i] !== exp_bytes[d.exp_base+q_par]) begin
        mismatches++;
        fail($sformatf(
             "%s: tail A(%0d) is %0d, model %0d",
             d.name,
             q_par,
             $signed(
                 dec.tail[2*d.memory+i]
             ),
             $signed(
                 exp_bytes[d.exp_base+q_par]
             )
             ));
      end
    end
    if (mismatches > 0) begin
      fail($sformatf("%s: %0d channel-store mismatches", d.name, mismatches));
    end
  endtask

  // Runs in the handshake cycle, before the next job can touch the buffer
  function automatic void check_harq(input job_desc_t d);
    int mismatches;
    bit written;
    mismatches = 0;
    written = (d.status == 0) && (d.harq != 0) && (d.err == 0 || d.err == ERR_HARQ_WR);
    if (written) begin
      if (expected_writes.exists(d.harq_addr)) begin
        expected_writes[d.harq_addr]++;
      end else begin
        expected_writes[d.harq_addr] = 1;
      end
    end
    if (d.harq != 0 && d.status == 0) begin
      if ((expected_writes.exists(
              d.harq_addr
          ) ? expected_writes[d.harq_addr] : 0) != (write_count.exists(
              d.harq_addr
          ) ? write_count[d.harq_addr] : 0)) begin
        fail($sformatf("%s: HARQ write-back count differs", d.name));
      end
    end

    if (d.harq != 0 && d.status == 0 && d.err != ERR_HARQ_WR) begin
      for (int q = 0; q < d.ncb; q++) begin
        logic [7:0] want;
        want = (d.err == 0) ? exp_bytes[d.exp_base+q] : old_bytes[d.old_base+q];
        if (mem_read(d.harq_addr + longint'(q)) !== want) begin
          mismatches++;
          if (mismatches <= 5) begin
            fail($sformatf(
                 "%s: HARQ byte %0d is %0d, expected %0d",
                 d.name,
                 q,
                 $signed(
                     mem_read(d.harq_addr + longint'(q))
                 ),
                 $signed(
                     want
                 )
                 ));
          end
        end
      end
      if (mem.exists(d.harq_addr - 1) || mem.exists(d.harq_addr + longint'(d.ncb))) begin
        fail($sformatf("%s: write outside the HARQ buffer", d.name));
      end
    end
    if (mismatches > 0) begin
      fail($sformatf("%s: %0d HARQ mismatches", d.name, mismatches));
    end
  endfunction

  int perf_checked;
  bit verbose;
  int early_tokens;

  // Write-back outcome of a token that left before its write-back ended
  bit note_seen;
  bit note_err;
  logic [1:0] note_resp;

  always @(posedge clk) begin
    if (rst_n && wb_note) begin
      if (note_seen) fail("second write-back outcome before the first was taken");
      note_seen = 1'b1;
      note_err  = wb_note_err;
      note_resp = wb_note_resp;
    end
  end

  int retired;
  int checked;
  bit hold_ready;

  task automatic consume();
    for (int j = 0; j < jobs.size(); j++) begin
      job_t got;
      job_t want;
      job_desc_t d;
      bit early;
      d = jobs[j];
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
      retired++;

      // an early token gets its write-back outcome later
      early = (got.harq_state == HARQ_PENDING);
      if (early) begin
        early_tokens++;
        while (!note_seen) @(negedge clk);
        note_seen = 1'b0;
        got.harq_state = note_err ? HARQ_UNDEFINED : HARQ_UPDATED;
        if (note_err) begin
          got.status    = ST_DMA_ERR;
          got.err_field = {2'b00, note_resp, XFER_HARQ_WR};
        end
        progress = cycle;
      end

      // token outcome
      want = make_token(d, j);
      if (d.status == 0) begin
        want.status     = status_e'(d.exp_status);
        want.err_field  = 8'(d.exp_err);
        want.harq_state = harq_state_e'(d.exp_state);
        want.ch_half    = got.ch_half;
      end
      if (got !== want) begin
        fail($sformatf(
             "%s: token status %0d detail %02x harq %0d, expected %0d %02x %0d",
             d.name,
             got.status,
             got.err_field,
             got.harq_state,
             want.status,
             want.err_field,
             want.harq_state
             ));
        if (verbose) begin
          $display("got  tag %h k %0d e %0d k0 %0d idx %0d in %h harq %h dec %0d set %0d", got.tag,
                   got.k, got.e, got.k0, got.ring_index, got.in_addr, got.harq_addr, got.dec_shift,
                   got.hd_set);
          $display("want tag %h k %0d e %0d k0 %0d idx %0d in %h harq %h dec %0d set %0d",
                   want.tag, want.k, want.e, want.k0, want.ring_index, want.in_addr,
                   want.harq_addr, want.dec_shift, want.hd_set);
        end
      end
      check_harq(d);
      if (verbose) begin
        $display("INFO derm %s: token out at cycle %0d%s", d.name, cycle,
                 early ? ", before its write-back" : "");
      end

      if (early || (d.status == 0 && d.exp_status == 0)) begin
        if (d.exp_status == 0) check_store(d, got.ch_half);
        if (d.perf > 0) begin
          int cycles;
          cycles = loaded_at[j] - first_beat[j];
          $display("INFO derm %s: first input beat to loaded in %0d cycles (limit %0d)", d.name,
                   cycles, d.perf);
          if (cycles > d.perf) begin
            fail($sformatf("%s: load took %0d cycles, limit %0d", d.name, cycles, d.perf));
          end
          perf_checked++;
        end
        repeat (d.hold) @(negedge clk);
        @(negedge clk);
        dec.half         <= got.ch_half;
        dec.release_half <= 1'b1;
        @(posedge clk);
        dec.release_half <= 1'b0;
      end
      checked++;
    end
  endtask

  // ===========================================================================
  // Reset under traffic
  // ===========================================================================
  localparam string BENCH = "derm";

  `include "ptd_derm_tb_reset.svh"

  assign beat_taken = {
    harq_wr.data_valid && harq_wr.data_ready,
    harq_rd.data_valid && harq_rd.data_ready,
    in_rd.data_valid && in_rd.data_ready
  };
  assign beat_last = {harq_wr.data_last, harq_rd.data_last, in_rd.data_last};

  function automatic int point_index(input string name);
    if (name == "input") return 0;
    if (name == "harq_rd") return 1;
    if (name == "harq_wr") return 2;
    return -1;
  endfunction

  function automatic int point_jobs();
    return jobs.size();
  endfunction

  function automatic bit eligible(input int index);
    job_desc_t d;
    d = jobs[index];
    if (d.status != 0 || d.err != 0) return 1'b0;
    if (reset_at == "harq_rd") return d.harq == 2;
    if (reset_at == "harq_wr") return d.harq != 0;
    return 1'b1;
  endfunction

  function automatic int point_beats();
    return (((reset_at == "input") ? jobs[reset_job].e : jobs[reset_job].ncb) + 31) / 32;
  endfunction

  function automatic string active_outputs();
    string names;
    names = "";
    if (job_out.valid !== 1'b0) names = {names, " job_out.valid"};
    if (in_rd.req_valid !== 1'b0) names = {names, " in_rd.req_valid"};
    if (harq_rd.req_valid !== 1'b0) names = {names, " harq_rd.req_valid"};
    if (harq_wr.req_valid !== 1'b0) names = {names, " harq_wr.req_valid"};
    if (harq_wr.data_valid !== 1'b0) names = {names, " harq_wr.data_valid"};
    if (llr.we !== 1'b0) names = {names, " llr.we"};
    if (llr.re !== 1'b0) names = {names, " llr.re"};
    if (llr.tail_we !== 1'b0) names = {names, " llr.tail_we"};
    if (llr.loaded !== 1'b0) names = {names, " llr.loaded"};
    if (wb_note !== 1'b0) names = {names, " wb_note"};
    return names;
  endfunction

  int abandoned;
  longint unsigned reset_cycle;

  task automatic reset_under_traffic();
    abandoned   = accepted - checked;
    reset_cycle = cycle;
    $display("INFO derm: reset at cycle %0d for %0d cycles, point %s %s of job %s", cycle,
             reset_cycles, reset_at, reset_beat, jobs[reset_job].name);
    $display("INFO derm: %0d jobs checked, %0d abandoned", checked, abandoned);
    $display("INFO derm: asserted before the reset:%s", active_outputs());

    rst_n            <= 1'b0;
    job_in.valid     <= 1'b0;
    job_out.ready    <= 1'b0;
    dec.re           <= '0;
    dec.release_half <= 1'b0;
    hold_ready   = 1'b0;
    backpressure = 1'b0;
    for (int c = 1; c <= reset_cycles; c++) begin
      @(posedge clk);
      check_quiet($sformatf("reset cycle %0d of %0d", c, reset_cycles));
    end
    @(negedge clk);

    // Only what the abandoned jobs left is cleared. The error count stays, and
    // the list runs again in full with every check.
    read_faults[CLIENT_IN].delete();
    read_faults[CLIENT_HARQ].delete();
    write_faults.delete();
    write_count.delete();
    expected_writes.delete();
    first_beat.delete();
    loaded_at.delete();
    note_seen = 1'b0;
    retired   = 0;
    checked   = 0;
    rst_n <= 1'b1;

    // nothing left over
    for (int c = 1; c <= int'(QUIET_AFTER_RESET); c++) begin
      check_quiet($sformatf("cycle %0d after reset", c));
      if (llr.free !== 2'b11) begin
        fail($sformatf("cycle %0d after reset, channel-store halves free %b", c, llr.free));
      end
      @(negedge clk);
    end
  endtask

  task automatic run_with_reset();
    bit reached;
    reached = 1'b0;
    fork
      begin
        fork
          produce();
          consume();
        join
      end
      begin
        wait_point();
        reached = 1'b1;
      end
    join_any
    disable fork;
    if (!reached) begin
      $display("FAIL derm: reset point %s never came, every job retired", reset_at);
      $fatal(1);
    end
    reset_under_traffic();
    fork
      produce();
      consume();
    join
  endtask

  initial begin
    job_in.valid     = 1'b0;
    job_in.job       = '0;
    job_out.ready    = 1'b0;
    dec.half         = 1'b0;
    dec.re           = '0;
    dec.row          = '0;
    dec.release_half = 1'b0;
    perf_checked     = 0;
    early_tokens     = 0;
    note_seen        = 1'b0;
    retired          = 0;
    checked          = 0;
    hold_ready       = 1'b0;
    @(posedge rst_n);
    if (reset_at == "") begin
      fork
        produce();
        consume();
      join
    end else begin
      run_with_reset();
    end

    repeat (20) @(posedge clk);
    if (checked != jobs.size()) begin
      fail($sformatf("%0d of %0d jobs checked", checked, jobs.size()));
    end
    if (errors != 0) begin
      $display("FAIL derm %0d errors", errors);
      $fatal(1);
    end
    $display("PASS derm: %0d jobs%s, %0d passed on before their write-back%s", jobs.size(),
             (perf_checked != 0) ? $sformatf(", %0d timed", perf_checked) : "", early_tokens,
             (reset_at != "") ? $sformatf(", reset at cycle %0d for %0d cycles with %0d abandoned",
                                          reset_cycle, reset_cycles, abandoned) : "");
    $finish;
  end

  // ===========================================================================
  // Start
  // ===========================================================================
  initial begin
    string path;
    int seed;
    int value;
    rst_n = 1'b0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL derm: no +cases file");
      $fatal(1);
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    verbose = $test$plusargs("verbose");
    if ($value$plusargs("stall=%d", value)) begin
      stall_percent = value;
    end
    if ($value$plusargs("lat_min=%d", value)) begin
      latency_min = value;
    end
    if ($value$plusargs("lat_max=%d", value)) begin
      latency_max = value;
    end
    read_cases(path);
    read_reset_point();
    if (reset_at != "") draw_point();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
