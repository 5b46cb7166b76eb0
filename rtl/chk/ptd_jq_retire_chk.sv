// =============================================================================
// ptd_jq_retire_chk.sv : consumed descriptors retire once, in ring order
// =============================================================================

module ptd_jq_retire_chk
  import ptd_pkg::*;
#(
    parameter  int unsigned STALL_LIMIT = 1_000_000,
    parameter  bit          ENCODER_EN  = 1'b1,
    localparam int unsigned TALLY_W     = 32
) (
    input logic clk,
    input logic rst_n,

    // rings
    input ring_idx_t [            1:0] ring_cons,
    input logic                        cpl_reset,
    input logic      [RING_LOG2_W-1:0] cpl_size,
    input addr_t                       cpl_base,
    input ring_idx_t                   cpl_prod,
    input ring_idx_t                   cpl_cons,
    input logic                        cpl_err_valid,

    // descriptor requests
    input logic desc_req_valid,
    input logic desc_req_ready,

    // job tokens to the decode and encode paths
    input logic dec_job_valid,
    input logic dec_job_ready,
    input job_t dec_job,
    input logic enc_job_valid,
    input logic enc_job_ready,
    input job_t enc_job,

    // record writes
    input logic     cpl_req_valid,
    input logic     cpl_req_ready,
    input addr_t    cpl_req_addr,
    input dma_len_t cpl_req_len,
    input logic     cpl_data_valid,
    input logic     cpl_data_ready,
    input beat_t    cpl_data,
    input logic     cpl_rsp_valid,
    input logic     cpl_rsp_ready,
    input logic     cpl_rsp_err,

    // descriptor models, by ring
    input ring_idx_t [1:0]              ring_mask,
    input ring_e                        req_ring,
    input ring_idx_t [1:0]              ring_req_first,
    input ring_idx_t [1:0]              ring_req_count,
    input ring_idx_t [1:0]              ring_req_offset,
    input ring_idx_t [1:0]              ring_req_window,
    input ring_idx_t [1:0]              cons_last,
    input ring_idx_t [1:0]              prod_last,
    input ring_idx_t [1:0]              cons_step,
    input logic      [1:0]              reset_seen,
    input logic      [1:0]              consume,
    input logic      [1:0][TALLY_W-1:0] open_count,
    input ring_idx_t [1:0]              open_index,
    input logic      [1:0]              open_failed,
    input logic      [1:0][TALLY_W-1:0] open_age,
    input logic      [1:0][TALLY_W-1:0] wait_count,
    input ring_idx_t [1:0]              wait_index,
    input logic      [1:0]              wait_failed,

    // records passed, by ring
    output logic [1:0] record_retire
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned SLOTS = 1 << RING_IDX_W;
  localparam int unsigned REC_BYTES = 32;
  localparam int unsigned REC_STATUS = CPL_STATUS * 8;
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;
  localparam int unsigned REC_PHASE = CPL_PHASE * 8 + 31;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Requests and job tokens
  // ===========================================================================
  logic      req_take;
  ring_idx_t req_first;
  ring_idx_t req_count;
  ring_idx_t req_offset;
  ring_idx_t req_window;
  logic      token           [RINGS];
  job_t      token_job       [RINGS];
  logic      wait_head_failed[RINGS];
  ring_idx_t wait_head_index [RINGS];

  always_comb begin
    req_take            = desc_req_valid && desc_req_ready;
    req_first           = ring_req_first[req_ring];
    req_count           = ring_req_count[req_ring];
    req_offset          = ring_req_offset[req_ring];
    req_window          = ring_req_window[req_ring];

    token[RING_DEC]     = dec_job_valid && dec_job_ready;
    token[RING_ENC]     = ENCODER_EN && enc_job_valid && enc_job_ready;
    token_job[RING_DEC] = dec_job;
    token_job[RING_ENC] = enc_job;
    for (int ring = 0; ring < RINGS; ring++) begin
      wait_head_index[ring]  = wait_count[ring] != '0 ? wait_index[ring] : '0;
      wait_head_failed[ring] = wait_count[ring] != '0 && wait_failed[ring];
    end
  end

  // ===========================================================================
  // Records in the completion ring
  // ===========================================================================
  // Each data beat is one record, paired in order with the slots of accepted
  // requests. A slot counts as written when the response of its write
  // returns OKAY, and its record retires when CPL_PROD steps past it.
  typedef struct packed {
    ring_idx_t first;
    ring_idx_t count;
  } write_t;

  typedef struct packed {
    logic      ring;
    ring_idx_t index;
    logic      phase;
    status_e   status;
  } record_t;

  write_t      writes         [    $];
  ring_idx_t   beat_slots     [    $];
  record_t     beat_records   [    $];
  ring_idx_t   cpl_mask;
  ring_idx_t   cpl_last;
  logic        cpl_reset_seen;
  ring_idx_t   cpl_step;
  logic        retire;
  logic        phase;
  logic        slot_written   [SLOTS];
  record_t     slot_record    [SLOTS];
  record_t     retire_record;
  logic        retire_written;
  int unsigned retired;
  logic        room_short;
  ring_idx_t   late_slot;

  always_comb begin
    cpl_mask       = ~(RING_IDX_W'('1) << cpl_size);
    cpl_step       = (cpl_prod - cpl_last) & cpl_mask;
    retire         = !cpl_reset_seen && cpl_step != '0;
    retire_written = slot_written[cpl_last];
    retire_record  = slot_record[cpl_last];
    for (int ring = 0; ring < RINGS; ring++) begin
      record_retire[ring] = retire && retire_record.ring == ring[0];
    end
  end

  always_ff @(posedge clk) begin
    ring_idx_t first_slot;
    ring_idx_t slot;
    record_t   written;
    write_t    answer;
    if (!rst_n) begin
      cpl_last       <= '0;
      cpl_reset_seen <= 1'b0;
      phase          <= 1'b1;
      retired        <= 0;
      room_short     <= 1'b0;
      writes.delete();
      beat_slots.delete();
      beat_records.delete();
      slot_written <= '{default: 1'b0};
    end else begin
      // accepted writes and their beats
      cpl_last       <= cpl_prod;
      cpl_reset_seen <= cpl_reset;
      if (cpl_req_valid && cpl_req_ready) begin
        first_slot = ring_idx_t'((cpl_req_addr - cpl_base) >> $clog2(REC_BYTES));
        writes.push_back('{first: first_slot, count: ring_idx_t'(int'(cpl_req_len) / REC_BYTES)});
        for (int beat = 0; beat < int'(cpl_req_len) / REC_BYTES; beat++) begin
          beat_slots.push_back((first_slot + ring_idx_t'(beat)) & cpl_mask);
        end
      end
      if (cpl_data_valid && cpl_data_ready) begin
        beat_records.push_back('{ring: cpl_data[REC_RING], index: cpl_data[REC_INDEX+:RING_IDX_W],
                               phase: cpl_data[REC_PHASE],
                               status: status_e'(cpl_data[REC_STATUS+:8])});
      end
      room_short <= 1'b0;
      while (beat_slots.size() != 0 && beat_records.size() != 0) begin
        slot    = beat_slots.pop_front();
        written = beat_records.pop_front();
        slot_record[slot] <= written;
        if (((slot - cpl_cons) & cpl_mask) < ((cpl_prod - cpl_cons) & cpl_mask)) begin
          room_short <= 1'b1;
          late_slot  <= slot;
        end
      end

      // responses
      if (cpl_rsp_valid && cpl_rsp_ready && writes.size() != 0) begin
        answer = writes.pop_front();
        if (!cpl_rsp_err) begin
          for (int beat = 0; beat < int'(answer.count); beat++) begin
            slot_written[(answer.first+ring_idx_t'(beat))&cpl_mask] <= 1'b1;
          end
        end
      end

      // records passed
      if (retire) begin
        slot_written[cpl_last] <= 1'b0;
        retired <= retired + 1;
      end
      if (cpl_reset) phase <= 1'b1;
      else if (retire && ((cpl_last + 1'b1) & cpl_mask) == '0) phase <= !phase;
    end
  end

  // ===========================================================================
  // Fetch
  // ===========================================================================
  a_read_window :
  assert property (req_take |-> req_count != '0 && req_offset + req_count <= req_window)
  else
    $error(
        "FAIL: ring %0d read of %0d from %0d outside CONS to PROD", req_ring, req_count, req_first
    );

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    a_cons_step :
    assert property (!reset_seen[ring] |-> cons_step[ring] <= ring_idx_t'(1))
    else $error("FAIL: ring %0d CONS moved by %0d in one cycle", ring, cons_step[ring]);

    a_cons_range :
    assert property ((ring_cons[ring] & ~ring_mask[ring]) == '0)
    else $error("FAIL: ring %0d CONS %0d outside the ring", ring, ring_cons[ring]);

    a_cons_bound :
    assert property (consume[ring] |->
        ((prod_last[ring] - cons_last[ring]) & ring_mask[ring]) != '0)
    else $error("FAIL: ring %0d CONS passed PROD", ring);

    a_no_loss :
    assert property (open_age[ring] < STALL_LIMIT || cpl_err_valid)
    else
      $error(
          "FAIL: ring %0d job %0d not retired in %0d cycles", ring, open_index[ring], STALL_LIMIT
      );
  end

  // ===========================================================================
  // Job tokens
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_token
    a_job_consumed :
    assert property (token[ring] |-> wait_count[ring] != '0)
    else
      $error(
          "FAIL: ring %0d job %0d without a consumed descriptor", ring, token_job[ring].ring_index
      );

    a_job_order :
    assert property (token[ring] && wait_count[ring] != '0 |->
                     token_job[ring].ring == ring_e'(ring) &&
                     token_job[ring].ring_index == wait_head_index[ring])
    else
      $error(
          "FAIL: ring %0d job %0d, expected %0d",
          ring,
          token_job[ring].ring_index,
          wait_head_index[ring]
      );

    a_job_status :
    assert property (token[ring] && token_job[ring].status == ST_FETCH_ERR |->
                     wait_head_failed[ring])
    else
      $error(
          "FAIL: ring %0d job %0d is FETCH_ERR without a failed read",
          ring,
          token_job[ring].ring_index
      );
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  a_cpl_step :
  assert property (!cpl_reset_seen |-> cpl_step <= ring_idx_t'(1))
  else $error("FAIL: CPL_PROD moved by %0d in one cycle", cpl_step);

  a_cpl_range :
  assert property ((cpl_prod & ~cpl_mask) == '0)
  else $error("FAIL: CPL_PROD %0d outside the ring", cpl_prod);

  a_record_room :
  assert property (!room_short)
  else $error("FAIL: record written into slot %0d, between CPL_CONS and CPL_PROD", late_slot);

  a_record_written :
  assert property (retire |-> retire_written)
  else $error("FAIL: CPL_PROD passed slot %0d before its write returned OKAY", cpl_last);

  a_record_consumed :
  assert property (retire |-> open_count[retire_record.ring] != '0)
  else
    $error(
        "FAIL: ring %0d record %0d without a consumed descriptor",
        retire_record.ring,
        retire_record.index
    );

  a_record_order :
  assert property (retire && open_count[retire_record.ring] != '0 |->
                   retire_record.index == open_index[retire_record.ring])
  else
    $error(
        "FAIL: ring %0d record %0d, expected %0d",
        retire_record.ring,
        retire_record.index,
        open_index[retire_record.ring]
    );

  a_record_phase :
  assert property (retire |-> retire_record.phase == phase)
  else $error("FAIL: record in slot %0d has phase %0d", cpl_last, retire_record.phase);

  a_record_status :
  assert property (retire && retire_record.status == ST_FETCH_ERR |->
                   open_failed[retire_record.ring])
  else
    $error(
        "FAIL: ring %0d record %0d is FETCH_ERR without a failed read",
        retire_record.ring,
        retire_record.index
    );

  final $display("%m: %0d records checked", retired);

endmodule
