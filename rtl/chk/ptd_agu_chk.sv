// =============================================================================
// ptd_agu_chk.sv : address stream, shadow hand-over and handshakes
// =============================================================================

module ptd_agu_chk
  import ptd_pkg::*;
#(
    parameter int unsigned PAIR_W   = K_W - 1,
    parameter bit          TABLE_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // tokens
    input logic                      job_in_valid,
    input logic                      job_in_ready,
    input status_e                   job_in_status,
    input logic    [WIN_COUNT_W-1:0] job_in_windows,
    input logic                      job_out_valid,
    input logic                      job_out_ready,
    input job_t                      job_out_job,

    // table reads
    input logic     req_valid,
    input logic     req_ready,
    input addr_t    req_addr,
    input dma_len_t req_len,

    // write-back of a token passed on before it ended
    input logic        loaded_valid,
    input logic        loaded_ready,
    input harq_state_e loaded_harq_state,
    input logic        wb_note,

    // preparation and hand-over
    input logic prep_start,
    input logic prep_done,
    input logic job_switch,
    input logic half_start,
    input logic agu_ready,

    // address stream
    input logic                        streaming,
    input logic                        stream_table,
    input k_t                          act_k,
    input logic [ENGINES-1:0]          act_win_en,
    input logic [ PAIR_W-1:0]          act_win_pairs,
    input logic                        addr_valid,
    input logic                        addr_ready,
    input logic [  LANES-1:0]          addr_lane_en,
    input logic [  LANES-1:0][K_W-1:0] addr_addr,
    input logic                        addr_last,

    // table reads a beat ahead
    input logic              issue,
    input logic [PAIR_W-1:0] issue_beat,
    input logic              table_read,
    input logic [PAIR_W-1:0] table_beat,

    // beat FIFO
    input logic       fifo_push,
    input logic       fifo_pop,
    input logic [1:0] fifo_count
);

  localparam int unsigned PREP_LIMIT = 100;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sub-bank of address a by the bank map, written with divisions
  function automatic int subbank_of(input int a, input int k, input int windows);
    int steps;
    int rows;
    int window;
    int pair;
    int chunk;
    steps  = k / windows;
    rows   = (k + 15) / 16;
    window = a / steps;
    pair   = (a - window * steps) / 2;
    chunk  = pair / rows;
    return 2 * (window * (EXT_BANKS / windows) + chunk) + a % 2;
  endfunction

  logic             beat_conflict;
  logic             beat_range;
  logic [LANES-1:0] lane_en_expected;

  always_comb begin
    int windows;
    int subbank [LANES];
    windows = $countones(act_win_en);
    for (int lane = 0; lane < LANES; lane++) lane_en_expected[lane] = act_win_en[lane/2];
    beat_conflict = 1'b0;
    beat_range    = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      subbank[lane] = 0;
      if (addr_lane_en[lane]) begin
        if (addr_addr[lane] >= act_k) beat_range = 1'b1;
        else if (windows != 0)
          subbank[lane] = subbank_of(int'(addr_addr[lane]), int'(act_k), windows);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (addr_lane_en[lane] && addr_lane_en[other] && subbank[lane] == subbank[other]) begin
          beat_conflict = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_out_hold :
  assert property (job_out_valid && !job_out_ready |=> job_out_valid && $stable(job_out_job))
  else $error("FAIL: job_out token changed before it was taken");

  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_addr) && $stable(req_len))
  else $error("FAIL: table request changed before it was taken");

  // A switch or a new half-iteration drops leftover beats of an abandoned one
  // verilog_format: off
  a_addr_hold :
  assert property (addr_valid && !addr_ready |=> job_switch || half_start ||
                   (addr_valid && $stable(addr_addr) && $stable(addr_last)))
  else $error("FAIL: address beat changed before it was taken");
  // verilog_format: on

  // ===========================================================================
  // Table reads behind a HARQ write-back
  // ===========================================================================
  logic wb_open;
  logic req_waiting;
  logic req_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_open     <= 1'b0;
      req_waiting <= 1'b0;
    end else begin
      if (loaded_valid && loaded_ready && loaded_harq_state == HARQ_PENDING) wb_open <= 1'b1;
      else if (wb_note) wb_open <= 1'b0;
      req_waiting <= req_valid && !req_ready;
    end
  end

  assign req_start = req_valid && !req_waiting;

  a_table_after_wb :
  assert property (req_start |-> !wb_open)
  else $error("FAIL: table read requested while an earlier write-back is pending");

  a_note_open :
  assert property (wb_note |-> wb_open)
  else $error("FAIL: wb_note without a token passed on before its write-back ended");

  // ===========================================================================
  // Tokens and hand-over
  // ===========================================================================
  a_windows :
  assert property (job_in_valid && job_in_ready && job_in_status == ST_OK |->
                   job_in_windows inside {4'd1, 4'd2, 4'd4, 4'd8})
  else $error("FAIL: good job with window count %0d", job_in_windows);

  a_switch_ready :
  assert property (job_switch |-> agu_ready)
  else $error("FAIL: job_switch without a prepared shadow");

  a_switch_quiet :
  assert property (job_switch |-> !addr_valid)
  else $error("FAIL: address beat valid in the job_switch cycle");

  a_start_idle :
  assert property (half_start |-> !streaming)
  else $error("FAIL: half_start while the previous stream is issuing");

  int unsigned prep_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || prep_start) prep_cycles <= 0;
    else prep_cycles <= prep_cycles + 1;
  end

  a_prep_time :
  assert property (prep_done |-> prep_cycles < PREP_LIMIT)
  else $error("FAIL: start values took %0d cycles", prep_cycles);

  // ===========================================================================
  // Address stream
  // ===========================================================================
  int unsigned beats;
  logic        stream_open;

  always_ff @(posedge clk) begin
    if (!rst_n || job_switch) begin
      beats       <= 0;
      stream_open <= 1'b0;
    end else if (half_start) begin
      beats       <= 0;
      stream_open <= 1'b1;
    end else if (addr_valid && addr_ready) begin
      beats <= beats + 1;
      if (addr_last) stream_open <= 1'b0;
    end
  end

  a_beat_open :
  assert property (addr_valid |-> stream_open)
  else $error("FAIL: address beat outside a half-iteration");

  a_beat_count :
  assert property (addr_valid && addr_ready |-> addr_last == (beats + 1 == int'(act_win_pairs)))
  else $error("FAIL: last flag on beat %0d of %0d", beats, act_win_pairs);

  a_lane_enable :
  assert property (addr_valid |-> addr_lane_en == lane_en_expected)
  else $error("FAIL: lane enables do not match the window count");

  a_range :
  assert property (addr_valid |-> !beat_range)
  else $error("FAIL: address at or above K");

  a_fifo_overflow :
  assert property (fifo_push |-> fifo_count < 2'd2 || fifo_pop)
  else $error("FAIL: address FIFO overflow");

  a_fifo_underflow :
  assert property (fifo_pop |-> fifo_count != '0)
  else $error("FAIL: address FIFO underflow");

  a_conflict_free :
  assert property (addr_valid && !stream_table |-> !beat_conflict)
  else $error("FAIL: bank conflict in a natural or QPP beat");

  // ===========================================================================
  // Table duplicate map
  // ===========================================================================
  if (TABLE_EN) begin : g_table_chk
    a_seen_clear_quiet :
    assert property (g_table.u_table.seen_clear != '0 |-> g_table.u_table.b_pending == '0)
    else $error("FAIL: table entry pending while the duplicate map is cleared");
  end

  // ===========================================================================
  // Table read ahead
  // ===========================================================================
  // The table lanes reach read_addr two cycles after their read and stay there
  // until two cycles after the next read. A table beat must therefore be read
  // at least one cycle before its issue, and no other read may come between.
  logic              fetch_held;
  logic [PAIR_W-1:0] fetch_beat;
  logic              table_issue;

  assign table_issue = issue && stream_table;

  always_ff @(posedge clk) begin
    if (!rst_n || job_switch) begin
      fetch_held <= 1'b0;
    end else if (table_read) begin
      fetch_held <= 1'b1;
      fetch_beat <= table_beat;
    end else if (table_issue) begin
      fetch_held <= 1'b0;
    end
  end

  a_table_read_ahead :
  assert property (table_issue |-> fetch_held && fetch_beat == issue_beat)
  else $error("FAIL: table beat %0d issued without a read ahead of it", issue_beat);

  a_table_read_taken :
  assert property (table_read |-> !fetch_held || table_issue)
  else $error("FAIL: table read of beat %0d over beat %0d not yet issued", table_beat, fetch_beat);

endmodule

bind ptd_agu ptd_agu_chk #(
    .TABLE_EN(TABLE_EN)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_in_valid     (job_in.valid),
    .job_in_ready     (job_in.ready),
    .job_in_status    (job_in.job.status),
    .job_in_windows   (job_in.job.windows),
    .job_out_valid    (job_out.valid),
    .job_out_ready    (job_out.ready),
    .job_out_job      (job_out.job),
    .req_valid        (table_rd.req_valid),
    .req_ready        (table_rd.req_ready),
    .req_addr         (table_rd.req_addr),
    .req_len          (table_rd.req_len),
    .loaded_valid     (loaded.valid),
    .loaded_ready     (loaded.ready),
    .loaded_harq_state(loaded.job.harq_state),
    .wb_note          (wb_note),
    .prep_start       (prep_start),
    .prep_done        (prep_done),
    .job_switch       (half.job_switch),
    .half_start       (half.half_start),
    .agu_ready        (half.agu_ready),
    .streaming        (streaming),
    .stream_table     (stream_table),
    .act_k            (act_k),
    .act_win_en       (act_win_en),
    .act_win_pairs    (act_win_pairs),
    .addr_valid       (addr.valid),
    .addr_ready       (addr.ready),
    .addr_lane_en     (addr.lane_en),
    .addr_addr        (addr.addr),
    .addr_last        (addr.last),
    .issue            (issue),
    .issue_beat       (issue_beat),
    .table_read       (table_read),
    .table_beat       (table_beat),
    .fifo_push        (fifo_push),
    .fifo_pop         (fifo_pop),
    .fifo_count       (fifo_count)
);
