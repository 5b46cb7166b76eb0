// =============================================================================
// ptd_derm_chk.sv : load-stage handshake, FIFO and ownership checks
// =============================================================================

module ptd_derm_chk
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
#(
    parameter bit          HARQ_EN      = 1'b1,
    parameter int unsigned ROWS_DEPTH   = 4,
    parameter int unsigned ROWS_COUNT_W = $clog2(ROWS_DEPTH) + 1,
    parameter int unsigned IN_COUNT_W   = 8,
    parameter int unsigned HARQ_COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // job tokens
    input logic job_in_valid,
    input logic job_in_ready,
    input status_e job_in_status,
    input logic job_out_valid,
    input logic job_out_ready,
    input job_t job_out_job,

    // DMA clients
    input logic     in_req_valid,
    input logic     in_req_ready,
    input addr_t    in_req_addr,
    input dma_len_t in_req_len,
    input logic     in_data_valid,
    input logic     in_data_ready,
    input logic     in_data_last,
    input logic     harq_req_valid,
    input logic     harq_req_ready,
    input addr_t    harq_req_addr,
    input dma_len_t harq_req_len,
    input logic     harq_data_valid,
    input logic     harq_data_ready,
    input logic     harq_data_last,
    input logic     wb_req_valid,
    input logic     wb_req_ready,
    input addr_t    wb_req_addr,
    input dma_len_t wb_req_len,
    input logic     wb_data_valid,
    input logic     wb_data_ready,
    input beat_t    wb_data,
    input logic     wb_data_last,

    // channel-store port
    input logic       llr_we,
    input logic       llr_re,
    input logic       llr_half,
    input logic       llr_copy,
    input logic       llr_rhalf,
    input logic [1:0] llr_free,
    input logic       llr_loaded,
    input logic       llr_tail_we,

    // write-back outcome after an early token
    input logic wb_note,

    // internal FIFOs and sequencer
    input logic [ROWS_COUNT_W-1:0] rows_count,
    input logic [             1:0] rows_push,
    input logic                    rows_pop,
    input logic                    rows_re,
    input logic [   CH_BANK_W-1:0] rows_rbank,
    input logic [    CH_ROW_W-1:0] rows_rrow,
    input logic                    rows_read_pending,
    input logic [   CH_BANK_W-1:0] rows_read_bank,
    input logic [    CH_ROW_W-1:0] rows_read_row,
    input logic                    rows_write_pending,
    input logic [   CH_BANK_W-1:0] rows_write_bank,
    input logic [    CH_ROW_W-1:0] rows_write_row,
    input logic [    BEAT_OFS_W:0] in_consume,
    input logic [  IN_COUNT_W-1:0] in_avail,
    input logic [    BEAT_OFS_W:0] harq_consume,
    input logic [HARQ_COUNT_W-1:0] harq_avail,

    // expansion entry and remaining count
    input logic                    expand_s1_valid,
    input region_e                 expand_region,
    input logic    [  PHASE_W-1:0] expand_phase,
    input logic    [ROW_LANES-1:0] expand_punct,
    input logic    [PATTERN_W-1:0] pattern,
    input logic    [      E_W-1:0] expand_remain,
    input logic                    r_done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_job_out_hold :
  assert property (job_out_valid && !job_out_ready |=> job_out_valid && $stable(job_out_job))
  else $error("derm: job_out dropped or changed before ready");

  a_in_req_hold :
  assert property (in_req_valid && !in_req_ready |=> in_req_valid && $stable(
      in_req_addr
  ) && $stable(
      in_req_len
  ))
  else $error("derm: input read request dropped or changed before ready");

  a_harq_req_hold :
  assert property (harq_req_valid && !harq_req_ready |=> harq_req_valid && $stable(
      harq_req_addr
  ) && $stable(
      harq_req_len
  ))
  else $error("derm: HARQ read request dropped or changed before ready");

  a_wb_req_hold :
  assert property (wb_req_valid && !wb_req_ready |=> wb_req_valid && $stable(
      wb_req_addr
  ) && $stable(
      wb_req_len
  ))
  else $error("derm: HARQ write request dropped or changed before ready");

  a_wb_data_hold :
  assert property (wb_data_valid && !wb_data_ready |=> wb_data_valid && $stable(
      wb_data
  ) && $stable(
      wb_data_last
  ))
  else $error("derm: HARQ write beat dropped or changed before ready");

  // One input transfer at a time, and at most the two HARQ transfers of a job
  logic       in_open_q;
  logic [1:0] harq_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open_q   <= 1'b0;
      harq_open_q <= '0;
    end else begin
      if (in_req_valid && in_req_ready) begin
        in_open_q <= 1'b1;
      end else if (in_data_valid && in_data_ready && in_data_last) begin
        in_open_q <= 1'b0;
      end
      harq_open_q <= harq_open_q + 2'(harq_req_valid && harq_req_ready)
                   - 2'(harq_data_valid && harq_data_ready && harq_data_last);
    end
  end

  a_in_one :
  assert property (in_open_q |-> !in_req_valid)
  else $error("derm: second input read before the first ended");

  a_harq_two :
  assert property (harq_req_valid |-> harq_open_q < 2'd2)
  else $error("derm: third HARQ read before the first ended");

  // ===========================================================================
  // Channel-store ownership
  // ===========================================================================
  a_write_free :
  assert property (llr_we |-> llr_free[llr_half] && (!llr_copy || llr_free == 2'b11))
  else $error("derm: row write to a half that is being decoded");

  a_read_free :
  assert property (llr_re |-> llr_free[llr_rhalf])
  else $error("derm: row read from a half that is being decoded");

  a_tail_free :
  assert property (llr_tail_we |-> llr_free[llr_half])
  else $error("derm: tail write to a half that is being decoded");

  a_loaded_free :
  assert property (llr_loaded |-> llr_free[llr_half])
  else $error("derm: loaded pulse for a busy half");

  a_port_one :
  assert property (!(llr_we && llr_re))
  else $error("derm: row write and read in one cycle");

  // A half is marked loaded only for a job that leaves with status OK
  logic loaded_q;
  logic took_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q  <= 1'b0;
      took_ok_q <= 1'b0;
    end else begin
      if (job_in_valid && job_in_ready) begin
        loaded_q  <= 1'b0;
        took_ok_q <= (job_in_status == ST_OK);
      end else if (llr_loaded) begin
        loaded_q <= 1'b1;
      end
    end
  end

  a_loaded_once :
  assert property (llr_loaded |-> !loaded_q && took_ok_q)
  else $error("derm: second loaded pulse, or one for a failed job");

  a_loaded_ok :
  assert property (job_out_valid |-> (loaded_q == (job_out_job.status == ST_OK)))
  else $error("derm: token status disagrees with the half it holds");

  // The write-back outcome follows exactly one token that left with it pending
  logic pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (job_out_valid && job_out_ready && job_out_job.harq_state == HARQ_PENDING) begin
      pending_q <= 1'b1;
    end else if (wb_note) begin
      pending_q <= 1'b0;
    end
  end

  a_note_pending :
  assert property (wb_note |-> pending_q)
  else $error("derm: write-back outcome without a pending token");

  a_pending_blocks :
  assert property (pending_q |-> !job_in_ready)
  else $error("derm: next job taken before the pending write-back ended");

  a_pending_loaded :
  assert property (job_out_valid && job_out_job.harq_state == HARQ_PENDING |->
      loaded_q && job_out_job.status == ST_OK)
  else $error("derm: pending write-back on a token without a loaded half");

  a_loaded_half :
  assert property (job_out_valid && loaded_q |-> llr_free[job_out_job.ch_half] == 1'b0)
  else $error("derm: token names a half that is not marked loaded");

  // ===========================================================================
  // Row FIFO, byte FIFOs and read-modify-write
  // ===========================================================================
  a_rows_overflow :
  assert property (32'(rows_count) + 32'(rows_push[0]) + 32'(rows_push[1]) <=
      ROWS_DEPTH + 32'(rows_pop))
  else $error("derm: row FIFO overflow");

  a_rows_underflow :
  assert property (rows_pop |-> rows_count != '0)
  else $error("derm: row FIFO underflow");

  a_in_underflow :
  assert property (IN_COUNT_W'(in_consume) <= in_avail)
  else $error("derm: input stream consumed past its bytes");

  a_harq_underflow :
  assert property (HARQ_COUNT_W'(harq_consume) <= harq_avail)
  else $error("derm: HARQ stream consumed past its bytes");

  a_rmw_hazard :
  assert property (rows_re |->
      !(rows_read_pending && rows_read_bank == rows_rbank && rows_read_row == rows_rrow) &&
      !(rows_write_pending && rows_write_bank == rows_rbank && rows_write_row == rows_rrow))
  else $error("derm: row read before its pending write");

  // ===========================================================================
  // Expansion flags taken ahead
  // ===========================================================================
  a_punct_pattern :
  assert property (expand_s1_valid |-> expand_punct ==
      ((expand_region == REGION_SYS || expand_region == REGION_TSYS) ? '1 :
      ROW_LANES'(pattern >> expand_phase)))
  else $error("derm: punctured lanes of a chunk differ from the job's pattern");

  a_r_done_count :
  assert property (r_done == (expand_remain == '0))
  else $error("derm: r_done out of step with the remaining count");

  if (HARQ_EN) begin : g_wb_chk
    a_pack_overflow :
    assert property (g_wb.u_wb.e2_valid_q |-> g_wb.u_wb.pack_ready)
    else $error("derm: write-back packer overflow");

    a_skid_behind_output :
    assert property (g_wb.u_wb.skid_valid_q |-> g_wb.u_wb.out_valid_q)
    else $error("derm: write-back skid register holds a beat ahead of the output");
  end

endmodule

bind ptd_derm ptd_derm_chk #(
    .HARQ_EN     (HARQ_EN),
    .IN_COUNT_W  (IN_COUNT_W),
    .HARQ_COUNT_W(HARQ_COUNT_W)
) u_derm_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_in_valid      (job_in.valid),
    .job_in_ready      (job_in.ready),
    .job_in_status     (job_in.job.status),
    .job_out_valid     (job_out.valid),
    .job_out_ready     (job_out.ready),
    .job_out_job       (job_out.job),
    .in_req_valid      (in_rd.req_valid),
    .in_req_ready      (in_rd.req_ready),
    .in_req_addr       (in_rd.req_addr),
    .in_req_len        (in_rd.req_len),
    .in_data_valid     (in_rd.data_valid),
    .in_data_ready     (in_rd.data_ready),
    .in_data_last      (in_rd.data_last),
    .harq_req_valid    (harq_rd.req_valid),
    .harq_req_ready    (harq_rd.req_ready),
    .harq_req_addr     (harq_rd.req_addr),
    .harq_req_len      (harq_rd.req_len),
    .harq_data_valid   (harq_rd.data_valid),
    .harq_data_ready   (harq_rd.data_ready),
    .harq_data_last    (harq_rd.data_last),
    .wb_req_valid      (harq_wr.req_valid),
    .wb_req_ready      (harq_wr.req_ready),
    .wb_req_addr       (harq_wr.req_addr),
    .wb_req_len        (harq_wr.req_len),
    .wb_data_valid     (harq_wr.data_valid),
    .wb_data_ready     (harq_wr.data_ready),
    .wb_data           (harq_wr.data),
    .wb_data_last      (harq_wr.data_last),
    .llr_we            (llr.we),
    .llr_re            (llr.re),
    .llr_half          (llr.half),
    .llr_copy          (llr.copy),
    .llr_rhalf         (llr.rhalf),
    .llr_free          (llr.free),
    .llr_loaded        (llr.loaded),
    .llr_tail_we       (llr.tail_we),
    .wb_note           (wb_note),
    .rows_count        (u_rows.count_q),
    .rows_push         (u_rows.push),
    .rows_pop          (u_rows.pop),
    .rows_re           (u_rows.re),
    .rows_rbank        (u_rows.rbank),
    .rows_rrow         (u_rows.rrow),
    .rows_read_pending (u_rows.read_valid_q),
    .rows_read_bank    (u_rows.read_bank_q),
    .rows_read_row     (u_rows.read_row_q),
    .rows_write_pending(u_rows.write_valid_q),
    .rows_write_bank   (u_rows.write_bank_q),
    .rows_write_row    (u_rows.write_row_q),
    .in_consume        (in_consume),
    .in_avail          (in_avail),
    .harq_consume      (harq_consume),
    .harq_avail        (harq_avail),
    .expand_s1_valid   (u_expand.s1_valid_q),
    .expand_region     (u_expand.s1_chunk_q.region),
    .expand_phase      (u_expand.s1_chunk_q.phase),
    .expand_punct      (u_expand.s1_punct_q),
    .pattern           (pattern),
    .expand_remain     (u_expand.remain_q),
    .r_done            (r_done)
);
