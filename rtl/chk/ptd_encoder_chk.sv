// =============================================================================
// ptd_encoder_chk.sv : transmit path handshakes, queues and lane banks
// =============================================================================

module ptd_encoder_chk
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
#(
    parameter int unsigned PTR_W = 5
) (
    input logic clk,
    input logic rst_n,

    // job hand-over
    input logic job_in_valid,
    input logic job_in_ready,
    input job_t job_in_job,
    input logic job_out_valid,
    input logic job_out_ready,
    input job_t job_out_job,

    // token ring
    input logic [PTR_W-1:0] tail,
    input logic [PTR_W-1:0] issue_ptr,
    input logic [PTR_W-1:0] loaded_ptr,
    input logic [PTR_W-1:0] prep_ptr,
    input logic [PTR_W-1:0] code_ptr,
    input logic [PTR_W-1:0] coded_ptr,
    input logic [PTR_W-1:0] setup_ptr,
    input logic [PTR_W-1:0] rate_ptr,
    input logic [PTR_W-1:0] head,

    // buffers
    input logic       [         IN_ADDR_W:0] free_rows,
    input logic                              release_valid,
    input in_rows_t                          release_rows,
    input sys_count_t                        sys_free,
    input par_count_t                        par_free,
    input logic                              code_start,
    input sys_count_t                        code_sys_words,
    input par_count_t                        code_par_words,
    input logic       [           SLOTS-1:0] slot_prepped,
    input logic                              prep_pop,
    input logic                              prep_out_valid,
    input logic       [$clog2(PREP_DEPTH):0] prep_count,
    input logic                              prep_lane_busy,
    input logic                              prep_power_busy,
    input logic                              prep_power_held,
    input logic                              lanes_idle,
    input logic                              lanes_finishing,
    input logic                              code_qpp,
    input logic                              code_job_qpp,
    input k_t                                code_k,
    input k_t                                code_f1,
    input k_t                                code_f2,
    input k_t         [       ENC_LANES-1:0] pi_start,
    input k_t         [       ENC_LANES-1:0] step_start,
    input k_t                                step_delta,
    input logic       [                 2:0] sys_closed,
    input logic       [                 2:0] par_closed,
    input logic       [                 2:0] sys_queue_count,
    input logic       [                 2:0] par_queue_count,
    input logic                              rate_busy,
    input logic                              rate_stop,
    input status_e                           write_status,
    input logic       [ $clog2(LOADS_MAX):0] load_count,
    input logic       [$clog2(DONE_DEPTH):0] done_count,

    // read client
    input logic     rd_req_valid,
    input logic     rd_req_ready,
    input addr_t    rd_req_addr,
    input dma_len_t rd_req_len,

    // write client
    input logic     wr_req_valid,
    input logic     wr_req_ready,
    input addr_t    wr_req_addr,
    input dma_len_t wr_req_len,
    input logic     wr_data_valid,
    input logic     wr_data_ready,
    input beat_t    wr_data,
    input logic     wr_data_last,
    input logic     wr_rsp_valid,
    input logic     wr_rsp_ready,

    // lanes
    input logic                 lanes_active,
    input logic                 lanes_loaded,
    input logic                 lanes_table,
    input logic                 lanes_group_done,
    input logic [ENC_LANES-1:0] lanes_pending,
    input logic [ENC_LANES-1:0] lanes_grant,
    input k_t   [ENC_LANES-1:0] lanes_pi,
    input logic [          1:0] table_count,
    input logic                 table_push,
    input logic                 table_pop,

    // output queue
    input logic                       out_push,
    input logic                       out_pop,
    input logic [$clog2(OUT_DEPTH):0] out_held,
    input logic                       pack_flush,
    input logic                       pack_in_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  job_in_held :
  assert property (job_in_valid && !job_in_ready |=> job_in_valid && $stable(job_in_job))
  else $error("FAIL: encode job withdrawn or changed before it was taken");

  job_out_held :
  assert property (job_out_valid && !job_out_ready |=> job_out_valid && $stable(job_out_job))
  else $error("FAIL: encoder completion withdrawn or changed before it was taken");

  rd_req_held :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ))
  else $error("FAIL: input read request withdrawn or changed");

  wr_req_held :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_len
  ))
  else $error("FAIL: output write request withdrawn or changed");

  wr_data_held :
  assert property (wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ) && $stable(
      wr_data_last
  ))
  else $error("FAIL: output beat withdrawn or changed");

  // ===========================================================================
  // Token ring
  // ===========================================================================
  logic [PTR_W-1:0] queued;
  logic [PTR_W-1:0] issued;
  logic [PTR_W-1:0] loaded;
  logic [PTR_W-1:0] prepped;
  logic [PTR_W-1:0] started;
  logic [PTR_W-1:0] coded;
  logic [PTR_W-1:0] setup;
  logic [PTR_W-1:0] rated;

  assign queued  = tail - head;
  assign issued  = issue_ptr - head;
  assign loaded  = loaded_ptr - head;
  assign prepped = prep_ptr - head;
  assign started = code_ptr - head;
  assign coded   = coded_ptr - head;
  assign setup   = setup_ptr - head;
  assign rated   = rate_ptr - head;

  ring_bound :
  assert property (queued <= PTR_W'(SLOTS))
  else $error("FAIL: %0d tokens held in %0d slots", queued, SLOTS);

  stage_order :
  assert property (rated <= coded && coded <= started && started <= loaded && loaded <= issued
                   && issued <= queued)
  else $error("FAIL: stage pointers out of order");

  prep_order :
  assert property (started <= prepped && prepped <= queued)
  else $error("FAIL: lane set-up pointer outside the encode and tail pointers");

  setup_window :
  assert property (rated <= setup && setup <= queued && setup - rated <= PTR_W'(2))
  else $error("FAIL: rate-match set-up outside its two sets");

  // ===========================================================================
  // Rings of rows and words
  // ===========================================================================
  rows_bound :
  assert property (free_rows <= (IN_ADDR_W + 1)'(1 << IN_ADDR_W)
                   && (!release_valid || free_rows + (IN_ADDR_W + 1)'(release_rows)
                                         <= (IN_ADDR_W + 1)'(1 << IN_ADDR_W)))
  else $error("FAIL: input rows given back beyond the ring");

  words_bound :
  assert property (sys_free <= sys_count_t'(SYS_DEPTH) && par_free <= par_count_t'(PAR_DEPTH))
  else $error("FAIL: circular-buffer words given back beyond the ring");

  words_taken :
  assert property (code_start |-> sys_free >= code_sys_words && par_free >= code_par_words)
  else $error("FAIL: encode started without its circular-buffer words");

  // Only a QPP job follows the one before without the lanes going idle
  chained_qpp_only :
  assert property (code_start && !lanes_idle |-> lanes_finishing && code_qpp)
  else $error("FAIL: job started in busy lanes");

  // ===========================================================================
  // Lane set-up of the started job
  // ===========================================================================
  // Set-ups are held for exactly the prepared jobs between the encode and
  // set-up pointers, so the oldest one belongs to the job at the encode pointer
  logic [PTR_W-1:0] prepped_jobs;
  logic [PTR_W-1:0] held_setups;

  always_comb begin
    prepped_jobs = '0;
    for (int offset = 0; offset < SLOTS; offset++) begin
      logic [PTR_W-2:0] position;
      position = code_ptr[PTR_W-2:0] + (PTR_W - 1)'(offset);
      if (PTR_W'(offset) < prepped - started && slot_prepped[position]) begin
        prepped_jobs = prepped_jobs + 1'b1;
      end
    end
    held_setups = PTR_W'(prep_count) + PTR_W'(prep_lane_busy)
                + PTR_W'(prep_power_busy || prep_power_held);
  end

  prep_jobs_held :
  assert property (prepped_jobs == held_setups)
  else
    $error(
        "FAIL: %0d prepared jobs ahead of the encode stage, %0d set-ups held",
        prepped_jobs,
        held_setups
    );

  prep_queue_bound :
  assert property (prep_count <= ($clog2(PREP_DEPTH) + 1)'(PREP_DEPTH))
  else $error("FAIL: lane set-up queue overflow");

  prep_queue_nonempty :
  assert property (prep_pop |-> prep_out_valid)
  else $error("FAIL: lane set-up taken from an empty queue");

  prep_power_one :
  assert property (!(prep_power_busy && prep_power_held))
  else $error("FAIL: lane set-up doubling stage busy and held at once");

  // pi(i) = f1 i + f2 i^2, step(i) = pi(i + 16) - pi(i), delta = 512 f2, mod K
  logic setup_own;

  always_comb begin
    longint unsigned modulus;
    longint unsigned f1;
    longint unsigned f2;
    longint unsigned span;
    setup_own = 1'b1;
    modulus   = (code_k == '0) ? 64'd1 : 64'(code_k);
    f1        = 64'(code_f1);
    f2        = 64'(code_f2);
    span      = 64'(ENC_LANES);
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      longint unsigned index;
      longint unsigned pi_value;
      longint unsigned step_value;
      index      = 64'(lane);
      pi_value   = (f1 * index + f2 * index * index) % modulus;
      step_value = (f1 * span + f2 * (2 * span * index + span * span)) % modulus;
      if (64'(pi_start[lane]) != pi_value || 64'(step_start[lane]) != step_value) begin
        setup_own = 1'b0;
      end
    end
    if (64'(step_delta) != (f2 * 2 * span * span) % modulus) setup_own = 1'b0;
  end

  qpp_setup_own_job :
  assert property (code_start && code_job_qpp |-> setup_own)
  else
    $error(
        "FAIL: QPP job started with the lane set-up of another job (K %0d f1 %0d f2 %0d pi(1) %0d)",
        code_k,
        code_f1,
        code_f2,
        pi_start[1]
    );

  closes_bound :
  assert property (sys_closed <= 3'd4 && par_closed <= 3'd4)
  else $error("FAIL: more closed jobs than contexts");

  write_queues_bound :
  assert property (sys_queue_count <= 3'd4 && par_queue_count <= 3'd4)
  else $error("FAIL: circular-buffer write queue overflow");

  load_queue_bound :
  assert property (load_count <= ($clog2(LOADS_MAX) + 1)'(LOADS_MAX))
  else $error("FAIL: more than %0d reads in flight", LOADS_MAX);

  done_queue_bound :
  assert property (done_count <= ($clog2(DONE_DEPTH) + 1)'(DONE_DEPTH))
  else $error("FAIL: completion queue overflow");

  stop_in_job :
  assert property (rate_stop |-> rate_busy)
  else $error("FAIL: rate matcher stopped outside a job");

  write_only_ok :
  assert property (wr_req_valid |-> write_status == ST_OK)
  else $error("FAIL: output write for a job that has failed");

  // ===========================================================================
  // Completion after the write response
  // ===========================================================================
  // Jobs that wrote complete OK or with an output write error, and never more
  // of them than responses have returned
  int unsigned requests;
  int unsigned responses;
  int unsigned written;
  logic        wrote;

  assign wrote = job_out_job.status == ST_OK
              || (job_out_job.status == ST_DMA_ERR && job_out_job.err_field[3:0] == XFER_ENC_OUT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requests  <= 0;
      responses <= 0;
      written   <= 0;
    end else begin
      if (wr_req_valid && wr_req_ready) requests <= requests + 1;
      if (wr_rsp_valid && wr_rsp_ready) responses <= responses + 1;
      if (job_out_valid && job_out_ready && wrote) written <= written + 1;
    end
  end

  completion_after_response :
  assert property (job_out_valid && wrote |-> written < responses)
  else $error("FAIL: completion before the output write response");

  responses_after_requests :
  assert property (responses <= requests)
  else $error("FAIL: more write responses taken than writes requested");

  // ===========================================================================
  // Lanes
  // ===========================================================================
  // A QPP group meets no bank conflict and is served in one cycle
  qpp_conflict_free :
  assert property (lanes_active && lanes_loaded && !lanes_table |-> lanes_group_done)
  else $error("FAIL: QPP group held by a bank conflict, pending %b", lanes_pending);

  always_comb begin
    for (int copy = 0; copy < IN_COPIES; copy++) begin
      for (int bank = 0; bank < IN_BANKS; bank++) begin
        logic [HALF_LANES-1:0] users;
        for (int lane = 0; lane < HALF_LANES; lane++) begin
          users[lane] = lanes_grant[copy*HALF_LANES+lane]
                     && lanes_pi[copy*HALF_LANES+lane][IN_BANK_W-1:0] == IN_BANK_W'(bank);
        end
        one_lane_per_bank :
        assert (!rst_n || $onehot0(users))
        else $error("FAIL: two lanes granted bank %0d of copy %0d", bank, copy);
      end
    end
  end

  // Each bound of a queue is asserted on its own, because the simulator checks
  // only the last operand of a property "and" (Verilator 5.052)
  table_queue_bound :
  assert property (table_push |-> table_count != 2'd2 || table_pop)
  else $error("FAIL: table beat queue overflow");

  table_queue_nonempty :
  assert property (table_pop |-> table_count != '0)
  else $error("FAIL: table beat queue underflow");

  // ===========================================================================
  // Output queue
  // ===========================================================================
  out_queue_bound :
  assert property (out_push |-> out_held < ($clog2(OUT_DEPTH) + 1)'(OUT_DEPTH) || out_pop)
  else $error("FAIL: output beat queue overflow");

  out_queue_nonempty :
  assert property (out_pop |-> out_held != '0)
  else $error("FAIL: output beat queue underflow");

  pack_flush_alone :
  assert property (pack_flush |-> !pack_in_valid)
  else $error("FAIL: packer flush met a new word");

endmodule

bind ptd_encoder ptd_encoder_chk #(
    .PTR_W(PTR_W)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_in_valid    (job_in.valid),
    .job_in_ready    (job_in.ready),
    .job_in_job      (job_in.job),
    .job_out_valid   (job_out.valid),
    .job_out_ready   (job_out.ready),
    .job_out_job     (job_out.job),
    .tail            (tail),
    .issue_ptr       (issue_ptr),
    .loaded_ptr      (loaded_ptr),
    .prep_ptr        (prep_ptr),
    .code_ptr        (code_ptr),
    .coded_ptr       (coded_ptr),
    .setup_ptr       (setup_ptr),
    .rate_ptr        (rate_ptr),
    .head            (head),
    .free_rows       (u_load.free_rows),
    .release_valid   (release_valid),
    .release_rows    (release_rows),
    .sys_free        (sys_free),
    .par_free        (par_free),
    .code_start      (code_start),
    .code_sys_words  (code_sys_words),
    .code_par_words  (code_par_words),
    .slot_prepped    (slot_prepped),
    .prep_pop        (prep_pop),
    .prep_out_valid  (prep_out_valid),
    .prep_count      (u_prep.count),
    .prep_lane_busy  (u_prep.lane_busy),
    .prep_power_busy (u_prep.power_busy),
    .prep_power_held (u_prep.power_held),
    .lanes_idle      (lanes_idle),
    .lanes_finishing (lanes_finishing),
    .code_qpp        (code_qpp_q),
    .code_job_qpp    (code_job.ilv_mode == ILV_QPP),
    .code_k          (code_job.k),
    .code_f1         (code_job.f1),
    .code_f2         (code_job.f2),
    .pi_start        (pi_start),
    .step_start      (step_start),
    .step_delta      (step_delta),
    .sys_closed      (sys_closed),
    .par_closed      (par_closed),
    .sys_queue_count (u_cbuf.u_sys_queue.count),
    .par_queue_count (u_cbuf.u_par_queue.count),
    .rate_busy       (rate_busy),
    .rate_stop       (rate_stop),
    .write_status    (write_job.status),
    .load_count      (u_load.queue_count),
    .done_count      (u_write.done_count),
    .rd_req_valid    (in_rd.req_valid),
    .rd_req_ready    (in_rd.req_ready),
    .rd_req_addr     (in_rd.req_addr),
    .rd_req_len      (in_rd.req_len),
    .wr_req_valid    (out_wr.req_valid),
    .wr_req_ready    (out_wr.req_ready),
    .wr_req_addr     (out_wr.req_addr),
    .wr_req_len      (out_wr.req_len),
    .wr_data_valid   (out_wr.data_valid),
    .wr_data_ready   (out_wr.data_ready),
    .wr_data         (out_wr.data),
    .wr_data_last    (out_wr.data_last),
    .wr_rsp_valid    (out_wr.rsp_valid),
    .wr_rsp_ready    (out_wr.rsp_ready),
    .lanes_active    (u_core.u_lanes.active),
    .lanes_loaded    (u_core.u_lanes.loaded),
    .lanes_table     (u_core.u_lanes.job_table),
    .lanes_group_done(u_core.u_lanes.group_done),
    .lanes_pending   (u_core.u_lanes.pending),
    .lanes_grant     (u_core.u_lanes.grant),
    .lanes_pi        (u_core.u_lanes.lane_pi),
    .table_count     (u_core.u_lanes.queue_count),
    .table_push      (u_core.u_lanes.queue_push),
    .table_pop       (u_core.u_lanes.queue_pop),
    .out_push        (u_write.push),
    .out_pop         (u_write.pop),
    .out_held        (u_write.held),
    .pack_flush      (u_rate_match.u_pack.flush),
    .pack_in_valid   (u_rate_match.u_pack.in_valid)
);
