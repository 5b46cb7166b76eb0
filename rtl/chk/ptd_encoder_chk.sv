// =============================================================================
// ptd_encoder_chk.sv : transmit path handshakes, queues and lane banks
// =============================================================================

module ptd_encoder_chk
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned PTR_W = 4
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

    // token ring and buffers
    input logic    [PTR_W-1:0] tail,
    input logic    [PTR_W-1:0] load_ptr,
    input logic    [PTR_W-1:0] code_ptr,
    input logic    [PTR_W-1:0] rate_ptr,
    input logic    [PTR_W-1:0] head,
    input logic    [      1:0] in_held,
    input logic    [      1:0] cb_held,
    input logic                load_busy,
    input logic                code_busy,
    input logic                rate_busy,
    input logic                table_wait,
    input logic                load_buffer,
    input logic                lanes_buffer,
    input logic                cbuf_buffer,
    input logic                rate_buffer,
    input status_e             write_status,

    // read client
    input logic     rd_req_valid,
    input logic     rd_req_ready,
    input addr_t    rd_req_addr,
    input dma_len_t rd_req_len,
    input logic     tbl_req_valid,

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
  logic [PTR_W-1:0] loaded;
  logic [PTR_W-1:0] coded;
  logic [PTR_W-1:0] rated;

  assign queued = tail - head;
  assign loaded = load_ptr - head;
  assign coded  = code_ptr - head;
  assign rated  = rate_ptr - head;

  ring_bound :
  assert property (queued <= PTR_W'(SLOTS))
  else $error("FAIL: %0d tokens held in %0d slots", queued, SLOTS);

  stage_order :
  assert property (rated <= coded && coded <= loaded && loaded <= queued)
  else $error("FAIL: stage pointers out of order");

  buffers_bound :
  assert property (in_held <= 2'd2 && cb_held <= 2'd2)
  else $error("FAIL: more than two buffers held");

  // The stage writing a buffer never uses the one its successor reads
  input_buffers_apart :
  assert property (load_busy && code_busy |-> load_buffer != lanes_buffer)
  else $error("FAIL: input buffer loaded while it is encoded");

  cb_buffers_apart :
  assert property (code_busy && rate_busy |-> cbuf_buffer != rate_buffer)
  else $error("FAIL: circular buffer written while it is rate matched");

  table_read_owned :
  assert property (tbl_req_valid |-> table_wait)
  else $error("FAIL: table read while the load stage owns the read client");

  write_only_ok :
  assert property (wr_req_valid |-> write_status == ST_OK)
  else $error("FAIL: output write for a job that has failed");

  // ===========================================================================
  // Completion after the write response
  // ===========================================================================
  logic requested;
  logic responded;

  always_ff @(posedge clk) begin
    if (!rst_n || (job_out_valid && job_out_ready)) begin
      requested <= 1'b0;
      responded <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) requested <= 1'b1;
      if (wr_rsp_valid && wr_rsp_ready) responded <= 1'b1;
    end
  end

  completion_after_response :
  assert property (job_out_valid |-> requested == responded)
  else $error("FAIL: completion before the output write response");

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

  table_queue_bound :
  assert property ((table_push |-> table_count != 2'd2 || table_pop)
                   and (table_pop |-> table_count != '0))
  else $error("FAIL: table beat queue overflow or underflow");

  // ===========================================================================
  // Output queue
  // ===========================================================================
  out_queue_bound :
  assert property ((out_push |-> out_held < ($clog2(
      OUT_DEPTH
  ) + 1)'(OUT_DEPTH) || out_pop) and(out_pop |-> out_held != '0))
  else $error("FAIL: output beat queue overflow or underflow");

  pack_flush_alone :
  assert property (pack_flush |-> !pack_in_valid)
  else $error("FAIL: packer flush met a new word");

endmodule

bind ptd_encoder ptd_encoder_chk #(
    .SLOTS(SLOTS),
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
    .load_ptr        (load_ptr),
    .code_ptr        (code_ptr),
    .rate_ptr        (rate_ptr),
    .head            (head),
    .in_held         (in_held),
    .cb_held         (cb_held),
    .load_busy       (load_busy),
    .code_busy       (code_busy),
    .rate_busy       (rate_busy),
    .table_wait      (table_wait),
    .load_buffer     (u_load.job_buffer),
    .lanes_buffer    (u_core.u_lanes.job_buffer),
    .cbuf_buffer     (u_cbuf.job_buffer),
    .rate_buffer     (u_rate_match.job_buffer),
    .write_status    (write_job.status),
    .rd_req_valid    (in_rd.req_valid),
    .rd_req_ready    (in_rd.req_ready),
    .rd_req_addr     (in_rd.req_addr),
    .rd_req_len      (in_rd.req_len),
    .tbl_req_valid   (tbl_req_valid),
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
