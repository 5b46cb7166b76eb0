// =============================================================================
// ptd_derm_tb_reset.svh : reset point of the derm and output testbenches
// =============================================================================

// Included in the body of a testbench, which must declare clk, rst_n,
// accepted, hold_ready and the message name BENCH before it. The testbench
// drives beat_taken and beat_last from its three streams and gives the
// functions point_index, point_jobs, eligible, point_beats (of reset_job)
// and active_outputs. Backpressure starts on a beat of stream 0.

  // ===========================================================================
  // Reset point
  // ===========================================================================
  localparam int unsigned POINT_STREAMS = 3;
  localparam int unsigned STREAM_W = $clog2(POINT_STREAMS);
  localparam int unsigned QUIET_AFTER_RESET = 16;

  string reset_at;
  string reset_beat;
  int    reset_cycles;
  int    reset_job;
  int    reset_offset;
  int    reset_hold;

  // handshake and last flag of each stream, and whether its next beat opens
  // a transfer
  logic [POINT_STREAMS-1:0] beat_taken;
  logic [POINT_STREAMS-1:0] beat_last;
  bit   [POINT_STREAMS-1:0] beat_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_first <= '1;
    end else begin
      for (int s = 0; s < int'(POINT_STREAMS); s++) begin
        if (beat_taken[s]) beat_first[s] <= beat_last[s];
      end
    end
  end

  function automatic void read_reset_point();
    reset_at     = "";
    reset_beat   = "any";
    reset_cycles = 0;
    void'($value$plusargs("reset_at=%s", reset_at));
    void'($value$plusargs("reset_beat=%s", reset_beat));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    if (reset_at != "" && reset_at != "backpressure" && point_index(reset_at) < 0) begin
      $display("FAIL %s: unknown reset point %s", BENCH, reset_at);
      $fatal(1);
    end
  endfunction

  // Job, beat and hold of the reset point, all drawn from the seed
  task automatic draw_point();
    int candidates[$];
    for (int j = 0; j < point_jobs(); j++) begin
      if (eligible(j)) candidates.push_back(j);
    end
    if (candidates.size() == 0) begin
      $display("FAIL %s: no job reaches reset point %s", BENCH, reset_at);
      $fatal(1);
    end
    reset_job = candidates[$urandom%candidates.size()];
    reset_offset = $urandom % point_beats();
    reset_hold = 16 + $urandom % 185;
    if (reset_cycles <= 0) reset_cycles = 2 + $urandom % 11;
  endtask

  task automatic wait_point();
    int                  beats;
    logic [STREAM_W-1:0] stream;
    beats = 0;
    while (accepted <= reset_job) @(negedge clk);

    // every ready of the bench held low
    if (reset_at == "backpressure") begin
      while (!beat_taken[0]) @(negedge clk);
      backpressure = 1'b1;
      hold_ready   = 1'b1;
      repeat (reset_hold) @(negedge clk);
      return;
    end

    stream = STREAM_W'(point_index(reset_at));
    forever begin
      @(negedge clk);
      if (beat_taken[stream]) begin
        if (reset_beat == "first" && beat_first[stream]) return;
        if (reset_beat == "last" && beat_last[stream]) return;
        if (reset_beat == "any" && beats == reset_offset) return;
        beats++;
      end
    end
  endtask

  // Outputs are sampled 1 ns after a clock edge. In reset that is each rising
  // edge, because a unit takes its synchronous reset on the first rising edge
  // and may hold its outputs until then.
  task automatic check_quiet(input string when);
    string names;
    #1;
    names = active_outputs();
    if (names != "") fail($sformatf("%s, asserted:%s", when, names));
  endtask
