// =============================================================================
// ptd_jq_order_chk.sv : consumed descriptors retire once, in ring order
// =============================================================================

module ptd_jq_order_chk
  import ptd_pkg::*;
#(
    parameter int unsigned STALL_LIMIT = 1_000_000,
    parameter bit          ENCODER_EN  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // rings
    input addr_t     [1:0]                  ring_base,
    input logic      [1:0]                  ring_reset,
    input logic      [1:0][RING_LOG2_W-1:0] ring_size,
    input ring_idx_t [1:0]                  ring_prod,
    input ring_idx_t [1:0]                  ring_cons,
    input logic                             cpl_reset,
    input logic      [RING_LOG2_W-1:0]      cpl_size,
    input addr_t                            cpl_base,
    input ring_idx_t                        cpl_prod,
    input ring_idx_t                        cpl_cons,
    input logic                             cpl_err_valid,

    // descriptor reads
    input logic     desc_req_valid,
    input logic     desc_req_ready,
    input addr_t    desc_req_addr,
    input dma_len_t desc_req_len,
    input logic     desc_data_valid,
    input logic     desc_data_ready,
    input logic     desc_data_last,
    input logic     desc_data_err,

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
    input logic     cpl_rsp_err
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned SLOTS = 1 << RING_IDX_W;
  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned REC_BYTES = 32;
  localparam int unsigned REC_STATUS = CPL_STATUS * 8;
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;
  localparam int unsigned REC_PHASE = CPL_PHASE * 8 + 31;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================
  // Beats return in request order. A failed beat marks the descriptor that
  // holds it, which may then complete with FETCH_ERR.
  typedef struct packed {
    logic      ring;
    ring_idx_t first;
  } read_t;

  read_t       reads          [$];
  int unsigned read_beat;
  logic        fetch_failed   [RINGS][ring_idx_t];
  ring_idx_t   ring_mask      [RINGS];
  logic        req_ring;
  ring_idx_t   req_first;
  ring_idx_t   req_count;
  ring_idx_t   req_offset;
  ring_idx_t   req_window;
  logic        req_take;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring] = ~(RING_IDX_W'('1) << ring_size[ring]);
    end
    req_take   = desc_req_valid && desc_req_ready;
    req_ring   = desc_req_addr >= ring_base[RING_ENC] &&
        (ring_base[RING_ENC] >= ring_base[RING_DEC] || desc_req_addr < ring_base[RING_DEC]);
    req_first  = ring_idx_t'((desc_req_addr - ring_base[req_ring]) >> DESC_ALIGN_W);
    req_count  = ring_idx_t'(desc_req_len >> DESC_ALIGN_W);
    req_offset = (req_first - ring_cons[req_ring]) & ring_mask[req_ring];
    req_window = (ring_prod[req_ring] - ring_cons[req_ring]) & ring_mask[req_ring];
  end

  // ===========================================================================
  // Consumed descriptors, per ring
  // ===========================================================================
  // A descriptor is consumed when CONS steps past it. A ring reset moves CONS
  // to zero without consuming anything.
  typedef struct packed {
    ring_idx_t index;
    logic      failed;
  } open_t;

  ring_idx_t              cons_last    [RINGS];
  ring_idx_t              prod_last    [RINGS];
  logic                   reset_seen   [RINGS];
  ring_idx_t              cons_step    [RINGS];
  logic                   consume      [RINGS];
  open_t                  dec_open     [$];
  open_t                  enc_open     [$];
  int unsigned            open_count   [RINGS];
  open_t                  open_head    [RINGS];
  int unsigned            waiting      [RINGS];

  // Consumed and not yet handed to a path. Without the encoder, encode jobs
  // go straight to completion and are checked only by their records.
  open_t                  dec_wait     [$];
  open_t                  enc_wait     [$];
  logic                   token        [RINGS];
  job_t                   token_job    [RINGS];
  int unsigned            wait_count   [RINGS];
  open_t                  wait_head    [RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      cons_step[ring] = (ring_cons[ring] - cons_last[ring]) & ring_mask[ring];
      consume[ring]   = !reset_seen[ring] && cons_step[ring] != '0;
    end
    open_count[RING_DEC] = dec_open.size();
    open_count[RING_ENC] = enc_open.size();
    open_head[RING_DEC]  = open_count[RING_DEC] != 0 ? dec_open[0] : '0;
    open_head[RING_ENC]  = open_count[RING_ENC] != 0 ? enc_open[0] : '0;
    token[RING_DEC]      = dec_job_valid && dec_job_ready;
    token[RING_ENC]      = ENCODER_EN && enc_job_valid && enc_job_ready;
    token_job[RING_DEC]  = dec_job;
    token_job[RING_ENC]  = enc_job;
    wait_count[RING_DEC] = dec_wait.size();
    wait_count[RING_ENC] = enc_wait.size();
    wait_head[RING_DEC]  = wait_count[RING_DEC] != 0 ? dec_wait[0] : '0;
    wait_head[RING_ENC]  = wait_count[RING_ENC] != 0 ? enc_wait[0] : '0;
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

  write_t      writes      [$];
  write_t      answers     [$];
  ring_idx_t   beat_slots  [$];
  record_t     beat_records[$];
  ring_idx_t   cpl_mask;
  ring_idx_t   cpl_last;
  logic        cpl_reset_seen;
  ring_idx_t   cpl_step;
  logic        retire;
  logic        phase;
  logic        slot_written[SLOTS];
  record_t     slot_record [SLOTS];
  record_t     retire_record;
  logic        retire_written;
  int unsigned retired;

  always_comb begin
    cpl_mask       = ~(RING_IDX_W'('1) << cpl_size);
    cpl_step       = (cpl_prod - cpl_last) & cpl_mask;
    retire         = !cpl_reset_seen && cpl_step != '0;
    retire_written = slot_written[cpl_last];
    retire_record  = slot_record[cpl_last];
  end

  // ===========================================================================
  // Model update
  // ===========================================================================
  logic      room_short;
  ring_idx_t late_slot;

  always_ff @(posedge clk) begin
    ring_idx_t first_slot;
    ring_idx_t slot;
    record_t   written;
    write_t    answer;
    read_t     current;
    open_t     opened;
    if (!rst_n) begin
      cons_last      <= '{default: '0};
      prod_last      <= '{default: '0};
      reset_seen     <= '{default: 1'b0};
      cpl_last       <= '0;
      cpl_reset_seen <= 1'b0;
      phase          <= 1'b1;
      retired        <= 0;
      read_beat      <= 0;
      waiting        <= '{default: 0};
      room_short     <= 1'b0;
      reads.delete();
      dec_open.delete();
      enc_open.delete();
      dec_wait.delete();
      enc_wait.delete();
      writes.delete();
      answers.delete();
      beat_slots.delete();
      beat_records.delete();
      for (int ring = 0; ring < RINGS; ring++) fetch_failed[ring].delete();
      slot_written   <= '{default: 1'b0};
    end else begin
      // descriptor reads
      if (req_take) reads.push_back('{ring: req_ring, first: req_first});
      if (desc_data_valid && desc_data_ready && reads.size() != 0) begin
        current = reads[0];
        slot = (current.first + ring_idx_t'(read_beat / DESC_BEATS)) & ring_mask[current.ring];
        if (desc_data_err) fetch_failed[current.ring][slot] <= 1'b1;
        if (desc_data_last) begin
          void'(reads.pop_front());
          read_beat <= 0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end

      // consumed descriptors
      for (int ring = 0; ring < RINGS; ring++) begin
        cons_last[ring]  <= ring_cons[ring];
        prod_last[ring]  <= ring_prod[ring];
        reset_seen[ring] <= ring_reset[ring];
        if (open_count[ring] == 0 || (retire && retire_record.ring == ring[0])) waiting[ring] <= 0;
        else waiting[ring] <= waiting[ring] + 1;
        if (consume[ring]) begin
          opened = '{index: cons_last[ring], failed: fetch_failed[ring].exists(cons_last[ring])};
          if (ring_e'(ring) == RING_DEC) begin
            dec_open.push_back(opened);
            dec_wait.push_back(opened);
          end else begin
            enc_open.push_back(opened);
            if (ENCODER_EN) enc_wait.push_back(opened);
          end
          fetch_failed[ring].delete(cons_last[ring]);
        end
        if (ring_reset[ring]) fetch_failed[ring].delete();
      end

      // job tokens
      if (token[RING_DEC] && dec_wait.size() != 0) void'(dec_wait.pop_front());
      if (token[RING_ENC] && enc_wait.size() != 0) void'(enc_wait.pop_front());

      // record writes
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
        beat_records.push_back('{
            ring: cpl_data[REC_RING],
            index: cpl_data[REC_INDEX+:RING_IDX_W],
            phase: cpl_data[REC_PHASE],
            status: status_e'(cpl_data[REC_STATUS+:8])
        });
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
      if (cpl_rsp_valid && cpl_rsp_ready && writes.size() != 0) begin
        answer = writes.pop_front();
        if (!cpl_rsp_err) begin
          for (int beat = 0; beat < int'(answer.count); beat++) begin
            slot_written[(answer.first + ring_idx_t'(beat)) & cpl_mask] <= 1'b1;
          end
        end
      end

      if (retire) begin
        slot_written[cpl_last] <= 1'b0;
        retired <= retired + 1;
        if (retire_record.ring == RING_DEC && dec_open.size() != 0) void'(dec_open.pop_front());
        if (retire_record.ring == RING_ENC && enc_open.size() != 0) void'(enc_open.pop_front());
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
  else $error("FAIL: ring %0d read of %0d from %0d outside CONS to PROD", req_ring, req_count,
              req_first);

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    a_cons_step :
    assert property (!reset_seen[ring] |-> cons_step[ring] <= ring_idx_t'(1))
    else $error("FAIL: ring %0d CONS moved by %0d in one cycle", ring, cons_step[ring]);

    a_cons_range :
    assert property ((ring_cons[ring] & ~ring_mask[ring]) == '0)
    else $error("FAIL: ring %0d CONS %0d outside the ring", ring, ring_cons[ring]);

    a_cons_bound :
    assert property (consume[ring] |-> ((prod_last[ring] - cons_last[ring]) & ring_mask[ring]) != '0)
    else $error("FAIL: ring %0d CONS passed PROD", ring);

    a_no_loss :
    assert property (waiting[ring] < STALL_LIMIT || cpl_err_valid)
    else $error("FAIL: ring %0d job %0d not retired in %0d cycles", ring, open_head[ring].index,
                STALL_LIMIT);
  end

  // ===========================================================================
  // Job tokens
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_token
    a_job_consumed :
    assert property (token[ring] |-> wait_count[ring] != 0)
    else $error("FAIL: ring %0d job %0d without a consumed descriptor", ring,
                token_job[ring].ring_index);

    a_job_order :
    assert property (token[ring] && wait_count[ring] != 0 |->
                     token_job[ring].ring == ring_e'(ring) &&
                     token_job[ring].ring_index == wait_head[ring].index)
    else
      $error("FAIL: ring %0d job %0d, expected %0d", ring, token_job[ring].ring_index,
             wait_head[ring].index);

    a_job_status :
    assert property (token[ring] && token_job[ring].status == ST_FETCH_ERR |->
                     wait_head[ring].failed)
    else $error("FAIL: ring %0d job %0d is FETCH_ERR without a failed read", ring,
                token_job[ring].ring_index);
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
  assert property (retire |-> open_count[retire_record.ring] != 0)
  else
    $error("FAIL: ring %0d record %0d without a consumed descriptor", retire_record.ring,
           retire_record.index);

  a_record_order :
  assert property (retire && open_count[retire_record.ring] != 0 |->
                   retire_record.index == open_head[retire_record.ring].index)
  else
    $error("FAIL: ring %0d record %0d, expected %0d", retire_record.ring, retire_record.index,
           open_head[retire_record.ring].index);

  a_record_phase :
  assert property (retire |-> retire_record.phase == phase)
  else $error("FAIL: record in slot %0d has phase %0d", cpl_last, retire_record.phase);

  a_record_status :
  assert property (retire && retire_record.status == ST_FETCH_ERR |->
                   open_head[retire_record.ring].failed)
  else
    $error("FAIL: ring %0d record %0d is FETCH_ERR without a failed read", retire_record.ring,
           retire_record.index);

  final $display("ptd_jq_order_chk: %0d records checked", retired);

endmodule

bind ptd_job_queue ptd_jq_order_chk #(
    .ENCODER_EN(ENCODER_EN)
) u_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ring_base      (regs.ring_base),
    .ring_reset     (regs.ring_reset),
    .ring_size      (regs.ring_size),
    .ring_prod      (regs.ring_prod),
    .ring_cons      (regs.ring_cons),
    .cpl_reset      (regs.cpl_reset),
    .cpl_size       (regs.cpl_size),
    .cpl_base       (regs.cpl_base),
    .cpl_prod       (regs.cpl_prod),
    .cpl_cons       (regs.cpl_cons),
    .cpl_err_valid  (regs.cpl_err_valid),
    .desc_req_valid (desc_rd.req_valid),
    .desc_req_ready (desc_rd.req_ready),
    .desc_req_addr  (desc_rd.req_addr),
    .desc_req_len   (desc_rd.req_len),
    .desc_data_valid(desc_rd.data_valid),
    .desc_data_ready(desc_rd.data_ready),
    .desc_data_last (desc_rd.data_last),
    .desc_data_err  (desc_rd.data_err),
    .dec_job_valid  (dec_job.valid),
    .dec_job_ready  (dec_job.ready),
    .dec_job        (dec_job.job),
    .enc_job_valid  (enc_job.valid),
    .enc_job_ready  (enc_job.ready),
    .enc_job        (enc_job.job),
    .cpl_req_valid  (cpl_wr.req_valid),
    .cpl_req_ready  (cpl_wr.req_ready),
    .cpl_req_addr   (cpl_wr.req_addr),
    .cpl_req_len    (cpl_wr.req_len),
    .cpl_data_valid (cpl_wr.data_valid),
    .cpl_data_ready (cpl_wr.data_ready),
    .cpl_data       (cpl_wr.data),
    .cpl_rsp_valid  (cpl_wr.rsp_valid),
    .cpl_rsp_ready  (cpl_wr.rsp_ready),
    .cpl_rsp_err    (cpl_wr.rsp_err)
);
