// =============================================================================
// ptd_iter_ctrl_chk.sv : decode stage order and handshake rules
// =============================================================================

module ptd_iter_ctrl_chk
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job tokens
    input logic job_in_valid,
    input logic job_in_ready,
    input job_t job_in_job,
    input logic job_out_valid,
    input logic job_out_ready,
    input job_t job_out_job,

    // Active job and sequencing
    input status_e              job_status,
    input logic    [HALF_W-1:0] half_limit,
    input logic                 draining,
    input logic                 job_switch,
    input logic                 job_drop,
    input logic                 half_start,
    input logic    [HALF_W-1:0] half_index,
    input logic                 constituent,
    input logic                 hd_set,
    input logic                 siso_ready,
    input logic                 abandon,
    input logic                 release_half,
    input logic                 crc_start,
    input logic                 crc_busy,

    // Output sets
    input logic [1:0] reserved,
    input logic       reserve,
    input logic       reserve_set,
    input logic       set_release,
    input logic       set_release_set,

    // Write-back outcome
    input logic wb_note,
    input logic note_held
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_in_hold :
  assert property (job_in_valid && !job_in_ready |=> job_in_valid && $stable(job_in_job))
  else $error("FAIL: job_in token changed before it was taken");

  a_out_hold :
  assert property (job_out_valid && !job_out_ready |=> job_out_valid && $stable(job_out_job))
  else $error("FAIL: job_out token changed before it was taken");

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  a_drop_failed :
  assert property (job_drop |=> job_out_valid && (job_out_job.status != ST_OK) &&
                   job_out_job.setup_held)
  else $error("FAIL: job_drop without a failed token that holds its set-up");

  a_drop_alone :
  assert property (job_drop |-> !job_switch && !half_start)
  else $error("FAIL: job_drop together with a job switch or start");

  a_start_ready :
  assert property (half_start |-> siso_ready && !job_switch)
  else $error("FAIL: half-iteration started while the array was not ready");

  a_start_index :
  assert property (half_start |-> (half_index < half_limit) &&
                   (constituent == half_index[0]) && (hd_set == half_index[0]))
  else $error("FAIL: half-iteration %0d out of order", half_index);

  a_start_free_set :
  assert property (half_start |-> !reserved[hd_set])
  else $error("FAIL: half-iteration writes reserved set %0d", hd_set);

  a_switch_good_job :
  assert property (job_switch |-> job_status == ST_OK)
  else $error("FAIL: job switch to a failed job");

  a_abandon_running :
  assert property (abandon |-> draining)
  else $error("FAIL: abandon outside a half-iteration");

  a_crc_idle :
  assert property (crc_start |-> !crc_busy)
  else $error("FAIL: CRC check started while one runs");

  // One channel-store release per switched job, before the next switch
  logic switched;

  always_ff @(posedge clk) begin
    if (!rst_n) switched <= 1'b0;
    else if (job_switch) switched <= 1'b1;
    else if (release_half) switched <= 1'b0;
  end

  a_release_once :
  assert property (release_half |-> switched && !job_switch)
  else $error("FAIL: channel half released without a decoded job");

  a_switch_after_release :
  assert property (job_switch |-> !switched)
  else $error("FAIL: job switch before the previous half was released");

  // ===========================================================================
  // Write-back outcome
  // ===========================================================================
  a_note_single :
  assert property (wb_note |-> !note_held)
  else $error("FAIL: write-back outcome arrived before the previous one was used");

  a_out_resolved :
  assert property (job_out_valid |-> job_out_job.harq_state != HARQ_PENDING)
  else $error("FAIL: token %0d left with its write-back pending", job_out_job.ring_index);

  // ===========================================================================
  // Output sets
  // ===========================================================================
  a_reserve_free :
  assert property (reserve |-> !reserved[reserve_set])
  else $error("FAIL: set %0d reserved twice", reserve_set);

  a_release_reserved :
  assert property (set_release |-> reserved[set_release_set])
  else $error("FAIL: set %0d released while not reserved", set_release_set);

  // ===========================================================================
  // Token order and statistics
  // ===========================================================================
  localparam int unsigned DEPTH = 4;

  typedef struct packed {
    ring_e       ring;
    ring_idx_t   ring_index;
    logic [31:0] tag;
  } ident_t;

  ident_t [      DEPTH-1:0] order;
  logic   [$clog2(DEPTH):0] count;
  ident_t                   head;
  ident_t                   leaving;
  logic                     push;
  logic                     pop;

  assign push = job_in_valid && job_in_ready;
  assign pop = job_out_valid && job_out_ready;
  assign head = order[0];
  assign leaving = '{
          ring: job_out_job.ring,
          ring_index: job_out_job.ring_index,
          tag: job_out_job.tag
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      if (pop) begin
        for (int i = 0; i < DEPTH - 1; i++) order[i] <= order[i+1];
      end
      if (push)
        order[32'(count)-32'(pop)] <= '{
            ring: job_in_job.ring,
            ring_index: job_in_job.ring_index,
            tag: job_in_job.tag
        };
      count <= count + ($clog2(DEPTH) + 1)'(push) - ($clog2(DEPTH) + 1)'(pop);
    end
  end

  a_order_space :
  assert property (push |-> (count < ($clog2(DEPTH) + 1)'(DEPTH)) || pop)
  else $error("FAIL: more tokens in the decode stage than it can hold");

  a_order_nonempty :
  assert property (job_out_valid |-> count != '0)
  else $error("FAIL: job_out token that never entered");

  a_order :
  assert property (job_out_valid |-> leaving == head)
  else
    $error("FAIL: token %0d left out of order (expected %0d)", leaving.ring_index, head.ring_index);

  a_stats :
  assert property (job_out_valid && (job_out_job.status == ST_OK) |->
                   (job_out_job.stats.half_used != '0) &&
                   (job_out_job.stats.half_used <= job_out_job.half_limit) &&
                   (job_out_job.hd_set == !job_out_job.stats.half_used[0]) &&
                   (job_out_job.stats.crc_checked == (job_out_job.crc_len != '0)) &&
                   (job_out_job.stats.crc_checked || !job_out_job.stats.crc_pass))
  else $error("FAIL: statistics of token %0d inconsistent", job_out_job.ring_index);

  a_stop_reason :
  assert property (job_out_valid && (job_out_job.status == ST_OK) |->
      ((job_out_job.stats.stop_reason == STOP_LIMIT) &&
       (job_out_job.stats.half_used == job_out_job.half_limit)) ||
      ((job_out_job.stats.stop_reason == STOP_CRC) && job_out_job.stats.crc_pass &&
       (job_out_job.stats.half_used >= job_out_job.min_half)) ||
      ((job_out_job.stats.stop_reason == STOP_STABLE) && job_out_job.stab_en &&
       (job_out_job.stats.flips == '0) &&
       (job_out_job.stats.half_used >= job_out_job.min_half)))
  else
    $error(
        "FAIL: stop reason %0d of token %0d does not hold",
        job_out_job.stats.stop_reason,
        job_out_job.ring_index
    );

endmodule

bind ptd_iter_ctrl ptd_iter_ctrl_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_in_valid   (job_in.valid),
    .job_in_ready   (job_in.ready),
    .job_in_job     (job_in.job),
    .job_out_valid  (job_out.valid),
    .job_out_ready  (job_out.ready),
    .job_out_job    (job_out.job),
    .job_status     (job.status),
    .half_limit     (job.half_limit),
    .draining       (state == CTRL_DRAIN),
    .job_switch     (half.job_switch),
    .job_drop       (half.job_drop),
    .half_start     (half.half_start),
    .half_index     (half.half_index),
    .constituent    (half.constituent),
    .hd_set         (half.hd_set),
    .siso_ready     (siso.ready),
    .abandon        (siso.abandon),
    .release_half   (siso.release_half),
    .crc_start      (crc_start),
    .crc_busy       (crc_busy),
    .reserved       (reserved),
    .reserve        (finish && !wb_failed),
    .reserve_set    (out_half[0]),
    .set_release    (set_release),
    .set_release_set(set_release_set),
    .wb_note        (wb_note),
    .note_held      (note_q)
);
