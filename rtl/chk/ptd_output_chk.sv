// =============================================================================
// ptd_output_chk.sv : output-stage handshake and set release checks
// =============================================================================

module ptd_output_chk
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job tokens
    input logic    job_in_valid,
    input logic    job_in_ready,
    input status_e job_in_status,
    input logic    job_in_set,
    input k_t      job_in_k,
    input logic    job_out_valid,
    input logic    job_out_ready,
    input job_t    job_out_job,

    // hard decisions
    input logic     hd_re,
    input logic     hd_set,
    input logic     hard_req_valid,
    input logic     hard_req_ready,
    input addr_t    hard_req_addr,
    input dma_len_t hard_req_len,
    input logic     hard_data_valid,
    input logic     hard_data_ready,
    input beat_t    hard_data,
    input logic     hard_data_last,

    // soft output
    input logic     soft_start,
    input logic     soft_busy,
    input logic     soft_req_valid,
    input logic     soft_req_ready,
    input addr_t    soft_req_addr,
    input dma_len_t soft_req_len,
    input logic     soft_data_valid,
    input logic     soft_data_ready,
    input beat_t    soft_data,
    input logic     soft_data_last,

    // set release
    input logic set_release,
    input logic set_release_set
);

  localparam int unsigned BEAT_COUNT_W = $clog2(K_MAX / AXI_DATA_W) + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_job_out_hold :
  assert property (job_out_valid && !job_out_ready |=> job_out_valid && $stable(job_out_job))
  else $error("output: job_out dropped or changed before ready");

  a_hard_req_hold :
  assert property (hard_req_valid && !hard_req_ready |=> hard_req_valid && $stable(
      hard_req_addr
  ) && $stable(
      hard_req_len
  ))
  else $error("output: hard-decision request dropped or changed before ready");

  a_hard_data_hold :
  assert property (hard_data_valid && !hard_data_ready |=> hard_data_valid && $stable(
      hard_data
  ) && $stable(
      hard_data_last
  ))
  else $error("output: hard-decision beat dropped or changed before ready");

  a_soft_req_hold :
  assert property (soft_req_valid && !soft_req_ready |=> soft_req_valid && $stable(
      soft_req_addr
  ) && $stable(
      soft_req_len
  ))
  else $error("output: soft-output request dropped or changed before ready");

  a_soft_data_hold :
  assert property (soft_data_valid && !soft_data_ready |=> soft_data_valid && $stable(
      soft_data
  ) && $stable(
      soft_data_last
  ))
  else $error("output: soft-output beat dropped or changed before ready");

  a_soft_start_idle :
  assert property (soft_start |-> !soft_busy)
  else $error("output: soft stream started while busy");

  // ===========================================================================
  // Per-job bookkeeping
  // ===========================================================================
  logic took_ok_q;
  logic set_q;
  logic released_q;
  logic [BEAT_COUNT_W-1:0] beats_q;
  logic [BEAT_COUNT_W-1:0] hard_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took_ok_q   <= 1'b0;
      set_q       <= 1'b0;
      released_q  <= 1'b0;
      beats_q     <= '0;
      hard_sent_q <= '0;
    end else begin
      if (job_in_valid && job_in_ready) begin
        took_ok_q   <= (job_in_status == ST_OK);
        set_q       <= job_in_set;
        released_q  <= 1'b0;
        beats_q     <= BEAT_COUNT_W'((job_in_k + k_t'(AXI_DATA_W - 1)) >> $clog2(AXI_DATA_W));
        hard_sent_q <= '0;
      end else begin
        if (set_release) begin
          released_q <= 1'b1;
        end
        if (hard_data_valid && hard_data_ready) begin
          hard_sent_q <= hard_sent_q + BEAT_COUNT_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Set ownership
  // ===========================================================================
  a_release_once :
  assert property (set_release |-> took_ok_q && !released_q && set_release_set == set_q)
  else $error("output: set released twice, for a failed job or for the wrong set");

  a_release_before_out :
  assert property (job_out_valid |-> released_q == took_ok_q)
  else $error("output: token leaves without releasing its set");

  a_read_owned :
  assert property (hd_re |-> took_ok_q && !released_q && hd_set == set_q)
  else $error("output: hard-decision read outside the owned set");

  a_hard_last :
  assert property (hard_data_valid |-> hard_data_last == (hard_sent_q == beats_q - 1'b1))
  else $error("output: hard-decision last flag on the wrong beat");

  a_hard_count :
  assert property (job_out_valid && took_ok_q |-> hard_sent_q == beats_q)
  else $error("output: token leaves before every hard-decision beat was written");

endmodule

bind ptd_output ptd_output_chk u_output_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_in_valid   (job_in.valid),
    .job_in_ready   (job_in.ready),
    .job_in_status  (job_in.job.status),
    .job_in_set     (job_in.job.hd_set),
    .job_in_k       (job_in.job.k),
    .job_out_valid  (job_out.valid),
    .job_out_ready  (job_out.ready),
    .job_out_job    (job_out.job),
    .hd_re          (hd_rd.re),
    .hd_set         (hd_rd.set),
    .hard_req_valid (hard_wr.req_valid),
    .hard_req_ready (hard_wr.req_ready),
    .hard_req_addr  (hard_wr.req_addr),
    .hard_req_len   (hard_wr.req_len),
    .hard_data_valid(hard_wr.data_valid),
    .hard_data_ready(hard_wr.data_ready),
    .hard_data      (hard_wr.data),
    .hard_data_last (hard_wr.data_last),
    .soft_start     (soft_rd.start),
    .soft_busy      (soft_rd.busy),
    .soft_req_valid (soft_wr.req_valid),
    .soft_req_ready (soft_wr.req_ready),
    .soft_req_addr  (soft_wr.req_addr),
    .soft_req_len   (soft_wr.req_len),
    .soft_data_valid(soft_wr.data_valid),
    .soft_data_ready(soft_wr.data_ready),
    .soft_data      (soft_wr.data),
    .soft_data_last (soft_wr.data_last),
    .set_release    (set_release),
    .set_release_set(set_release_set)
);
