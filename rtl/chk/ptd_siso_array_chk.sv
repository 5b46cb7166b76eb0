// =============================================================================
// ptd_siso_array_chk.sv : SISO array write and handshake rules
// =============================================================================

module ptd_siso_array_chk
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input logic                                 job_switch,
    input logic                                 half_start,
    input logic                                 abandon,
    input logic                                 done,
    input logic                                 array_idle,
    input logic                                 array_run,
    input logic                                 array_clear,
    input logic [WIN_COUNT_W-1:0]               windows,
    input k_t                                   steps,
    input logic [ PAIR_CNT_W-1:0]               pairs,
    input logic [ PAIR_CNT_W-1:0]               pairs_taken,
    input logic                                 row_ok,
    input logic                                 en_ctl,
    input logic [    ENGINES-1:0]               engine_en,
    input logic [    ENGINES-1:0]               engine_active,
    input logic [    ENGINES-1:0]               out_valid,
    input logic                                 beat_take,
    input logic [            1:0]               beat_count,
    input logic                                 held_push,
    input logic [            1:0]               held_count,
    input logic [    ENGINES-1:0]               engine_busy,
    input logic [    ENGINES-1:0]               pool_read,
    input logic [    ENGINES-1:0][ENGINE_W-1:0] pool_read_bank,
    input logic [    ENGINES-1:0]               pool_write,
    input logic [    ENGINES-1:0][ENGINE_W-1:0] pool_write_bank,
    input logic [    ENGINES-1:0]               pool_end_req,
    input logic [    ENGINES-1:0][         1:0] pool_end_source,
    input logic                                 tail_valid,

    // Extrinsic streams
    input logic                               ext_rd_valid,
    input logic                               ext_rd_ready,
    input logic       [LANES-1:0][   K_W-1:0] ext_rd_addr,
    input ext_entry_t [LANES-1:0]             ext_rd_entry,
    input logic       [LANES-1:0]             ext_wr_valid,
    input logic                               ext_wr_ready,
    input logic                               ext_wr_idle,
    input logic       [LANES-1:0][   K_W-1:0] ext_wr_addr,
    input ext_entry_t [LANES-1:0]             ext_wr_entry,
    input logic       [LANES-1:0][SOFT_W-1:0] ext_wr_soft
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Extrinsic address map of the running half-iteration
  // ===========================================================================
  localparam int unsigned COUNT_W = K_W + 1;

  logic [  K_MAX-1:0] written;
  logic [COUNT_W-1:0] write_count;
  logic               abandoned;
  logic               duplicate;
  logic               out_of_range;
  k_t                 block;

  assign block = k_t'(32'(steps) * 32'(windows));

  always_comb begin
    duplicate    = 1'b0;
    out_of_range = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ext_wr_valid[lane] && ext_wr_ready) begin
        if (ext_wr_addr[lane] >= block) out_of_range = 1'b1;
        else if (written[ext_wr_addr[lane]]) duplicate = 1'b1;
        for (int other = 0; other < lane; other++) begin
          if (ext_wr_valid[other] && (ext_wr_addr[other] == ext_wr_addr[lane])) duplicate = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || half_start) begin
      written     <= '0;
      write_count <= '0;
      abandoned   <= 1'b0;
    end else begin
      if (array_clear) abandoned <= 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (ext_wr_valid[lane] && ext_wr_ready && (ext_wr_addr[lane] < block)) begin
          written[ext_wr_addr[lane]] <= 1'b1;
        end
      end
      if (ext_wr_ready) write_count <= write_count + COUNT_W'($countones(ext_wr_valid));
    end
  end

  a_write_once :
  assert property (!duplicate)
  else $error("FAIL: extrinsic address written twice in one half-iteration");

  a_write_range :
  assert property (!out_of_range)
  else $error("FAIL: extrinsic write beyond K");

  a_write_all :
  assert property (done && !abandoned |-> write_count == COUNT_W'(block))
  else $error("FAIL: half-iteration wrote %0d addresses of %0d", write_count, block);

  // ===========================================================================
  // Half-iteration order
  // ===========================================================================
  a_start_after_writes :
  assert property (half_start |-> array_idle && ext_wr_idle && (ext_wr_valid == '0) &&
                   (engine_busy == '0))
  else $error("FAIL: half-iteration started before the last write of the one before");

  a_switch_idle :
  assert property (job_switch |-> array_idle && !half_start)
  else $error("FAIL: job switch while the array runs");

  a_no_leftover_beat :
  assert property (half_start |-> !ext_rd_valid)
  else $error("FAIL: read beat left over from the previous half-iteration");

  a_beats_consumed :
  assert property (done && !abandoned |-> pairs_taken == pairs)
  else $error("FAIL: half-iteration ended with %0d of %0d beats", pairs_taken, pairs);

  a_row_before_beat :
  assert property (beat_take |-> row_ok && (beat_count != '0))
  else $error("FAIL: engines took a beat before it or its channel row arrived");

  // ===========================================================================
  // Registered enable
  // ===========================================================================
  a_beat_room :
  assert property (ext_rd_valid && ext_rd_ready |-> beat_count < 2'd2)
  else $error("FAIL: beat accepted into a full buffer");

  a_held_room :
  assert property (held_push |-> held_count < 2'd2)
  else $error("FAIL: output pair pushed into a full write buffer");

  a_enable_copies :
  assert property (engine_en == {ENGINES{en_ctl}})
  else $error("FAIL: engine enable copies differ");

  // The write buffer keeps one valid for every lane
  a_engines_in_step :
  assert property (array_run && en_ctl |->
                   ((out_valid & engine_active) == '0) ||
                   ((out_valid & engine_active) == engine_active))
  else $error("FAIL: active engines out of step, output valid %b", out_valid & engine_active);

  a_abandon_running :
  assert property (abandon |-> !array_idle || done)
  else $error("FAIL: abandon outside a half-iteration");

  // Window groups are disjoint, so a boundary store port serves one engine
  for (genvar b = 0; b < ENGINES; b++) begin : g_store
    logic [ENGINES-1:0] readers;
    logic [ENGINES-1:0] writers;

    for (genvar w = 0; w < ENGINES; w++) begin : g_engine
      assign readers[w] = pool_read[w] && (pool_read_bank[w] == ENGINE_W'(b));
      assign writers[w] = pool_write[w] && (pool_write_bank[w] == ENGINE_W'(b));
    end

    a_pool_one_reader :
    assert property ($onehot0(readers))
    else $error("FAIL: engines %b read boundary store %0d together", readers, b);

    a_pool_one_writer :
    assert property ($onehot0(writers))
    else $error("FAIL: engines %b write boundary store %0d together", writers, b);
  end

  // A half-iteration starts without waiting for the tail metrics, so the last
  // window must not ask for them before they are ready (source code 3 is the
  // tail in the pool's source encoding)
  for (genvar w = 0; w < ENGINES; w++) begin : g_tail
    a_tail_ready :
    assert property (pool_end_req[w] && pool_end_source[w] == 2'd3 |-> tail_valid)
    else $error("FAIL: engine %0d took the tail metrics before they were ready", w);
  end

  // ===========================================================================
  // Half-iteration timing
  // ===========================================================================
  // A half-iteration that starts in the cycle after the previous done of the
  // same job is timed from start to start. The worst figures are printed at
  // the end of the run.
  int   timing_cycle;
  int   timing_started;
  int   timing_done;
  int   timing_pairs;
  int   timing_period;
  int   timing_first;
  int   timing_halves;
  logic timing_beat;
  logic timing_switch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_cycle  <= 0;
      timing_done   <= -1;
      timing_period <= 0;
      timing_first  <= 0;
      timing_halves <= 0;
      timing_beat   <= 1'b1;
      timing_switch <= 1'b1;
    end else begin
      timing_cycle <= timing_cycle + 1;
      if (job_switch) timing_switch <= 1'b1;
      if (done) timing_done <= timing_cycle;
      if (half_start) begin
        if (!timing_switch && (timing_done == timing_cycle - 1)) begin
          timing_halves <= timing_halves + 1;
          if (timing_cycle - timing_started - timing_pairs > timing_period) begin
            timing_period <= timing_cycle - timing_started - timing_pairs;
          end
        end
        timing_started <= timing_cycle;
        timing_pairs   <= int'(pairs);
        timing_beat    <= 1'b0;
        timing_switch  <= 1'b0;
      end else if (ext_rd_valid && ext_rd_ready && !timing_beat) begin
        timing_beat <= 1'b1;
        if (timing_cycle - timing_started > timing_first) begin
          timing_first <= timing_cycle - timing_started;
        end
      end
    end
  end

  final
    $display(
        "ptd_siso_array_chk: %m half-iteration at most S/2 + %0d over %0d, first beat after %0d",
        timing_period,
        timing_halves,
        timing_first
    );

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_rd_hold :
  assert property (ext_rd_valid && !ext_rd_ready && !half_start && !job_switch |=>
                   ext_rd_valid && $stable(
      ext_rd_addr
  ) && $stable(
      ext_rd_entry
  ))
  else $error("FAIL: read beat changed before it was taken");

  // An abandoned half-iteration withdraws the writes not yet taken
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Verible puts every $stable argument on a line of its own
    // verilog_format: off
    a_wr_hold :
    assert property (ext_wr_valid[lane] && !ext_wr_ready && !abandon |=>
        ext_wr_valid[lane] && $stable(ext_wr_addr[lane]) && $stable(ext_wr_entry[lane]) &&
        $stable(ext_wr_soft[lane]))
    else $error("FAIL: write lane %0d changed before it was taken", lane);
    // verilog_format: on
  end

  a_wr_running :
  assert property ((ext_wr_valid != '0) |-> array_run)
  else $error("FAIL: write outside a running half-iteration");

endmodule

bind ptd_siso_array ptd_siso_array_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_switch     (half.job_switch),
    .half_start     (half.half_start),
    .abandon        (ctl.abandon),
    .done           (ctl.done),
    .array_idle     (state == ARRAY_IDLE),
    .array_run      (state == ARRAY_RUN),
    .array_clear    (state == ARRAY_CLEAR),
    .windows        (windows),
    .steps          (steps),
    .pairs          (pairs),
    .pairs_taken    (pairs_taken),
    .row_ok         (row_ok),
    .en_ctl         (en_ctl),
    .engine_en      (engine_en),
    .engine_active  (engine_active),
    .out_valid      (out_valid),
    .beat_take      (beat_take),
    .beat_count     (beat_count),
    .held_push      (held_push),
    .held_count     (held_count),
    .engine_busy    (engine_busy),
    .pool_read      (u_pool.read_pool),
    .pool_read_bank (u_pool.read_bank),
    .pool_write     (u_pool.write_pool),
    .pool_write_bank(u_pool.write_bank),
    .pool_end_req   (u_pool.bend_req),
    .pool_end_source(u_pool.source),
    .tail_valid     (tail_valid),
    .ext_rd_valid   (ext_rd.valid),
    .ext_rd_ready   (ext_rd.ready),
    .ext_rd_addr    (ext_rd.addr),
    .ext_rd_entry   (ext_rd.entry),
    .ext_wr_valid   (ext_wr.valid),
    .ext_wr_ready   (ext_wr.ready),
    .ext_wr_idle    (ext_wr.idle),
    .ext_wr_addr    (ext_wr.addr),
    .ext_wr_entry   (ext_wr.entry),
    .ext_wr_soft    (ext_wr.soft_llr)
);
