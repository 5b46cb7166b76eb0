// =============================================================================
// ptd_jq_order_chk.sv : consumed descriptors retire once, in ring order
// =============================================================================

module ptd_jq_order_chk
  import ptd_pkg::*;
#(
    parameter  int unsigned STALL_LIMIT  = 1_000_000,
    parameter  bit          ENCODER_EN   = 1'b1,
    parameter  int unsigned QUEUE_DEPTH  = 16,
    parameter  int unsigned BURST_DESCS  = 8,
    parameter  int unsigned TRANSFERS    = 4,
    parameter  int unsigned DEC_CHECKERS = 2,
    parameter  int unsigned ENC_CHECKERS = 3,
    localparam int unsigned COUNT_W      = $clog2(BURST_DESCS + 1),
    localparam int unsigned ROOM_W       = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned XFER_SLOT_W  = (TRANSFERS > 1) ? $clog2(TRANSFERS) : 1,
    localparam int unsigned XFER_FILL_W  = $clog2(TRANSFERS + 1),
    localparam int unsigned XFER_BEATS_W = $clog2(BURST_DESCS * DESC_BEATS),
    localparam int unsigned TRANSFER_W   = 1 + RING_IDX_W + COUNT_W + 1,
    localparam int unsigned ENTRY_W      = $clog2(QUEUE_DEPTH),
    localparam int unsigned ENTRY_FILL_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned BEAT_W       = $clog2(DESC_BEATS),
    localparam int unsigned HELD_W       = $clog2(QUEUE_DEPTH + DEC_CHECKERS + ENC_CHECKERS + 2)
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
    input logic     cpl_rsp_err,

    // fetch state
    input ring_idx_t [             1:0]                 fetch_index,
    input logic      [             1:0][    ROOM_W-1:0] reserved,
    input logic      [   TRANSFERS-1:0][TRANSFER_W-1:0] transfer,
    input logic      [   TRANSFERS-1:0]                 transfer_live,
    input logic      [ XFER_SLOT_W-1:0]                 xfer_head,
    input logic      [ XFER_SLOT_W-1:0]                 xfer_tail,
    input logic      [ XFER_FILL_W-1:0]                 xfer_fill,
    input logic      [XFER_BEATS_W-1:0]                 xfer_beats,

    // prefetch queues and readers
    input ring_idx_t [1:0][ QUEUE_DEPTH-1:0] entry_index,
    input logic      [1:0][ QUEUE_DEPTH-1:0] entry_err,
    input logic      [1:0][     ENTRY_W-1:0] entry_head,
    input logic      [1:0][     ENTRY_W-1:0] entry_tail,
    input logic      [1:0][ENTRY_FILL_W-1:0] entry_fill,
    input logic      [1:0]                   reading,
    input logic      [1:0][      BEAT_W-1:0] reader_beat,
    input logic      [1:0]                   capture,
    input logic      [1:0][      BEAT_W-1:0] capture_beat,
    input logic      [1:0]                   capture_last,
    input logic      [1:0]                   assembly_valid,
    input ring_idx_t [1:0]                   assembly_index,
    input logic      [1:0]                   assembly_err,
    input logic      [1:0][      HELD_W-1:0] checking,
    input logic      [1:0]                   ring_leave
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

  // Consumed and not yet out of the ring's checkers. Without the encoder,
  // encode jobs leave for completion rather than as tokens.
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
            enc_wait.push_back(opened);
          end
          fetch_failed[ring].delete(cons_last[ring]);
        end
        if (ring_reset[ring]) fetch_failed[ring].delete();
      end

      // jobs out of the checkers
      if (ring_leave[RING_DEC] && dec_wait.size() != 0) void'(dec_wait.pop_front());
      if (ring_leave[RING_ENC] && enc_wait.size() != 0) void'(enc_wait.pop_front());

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

  // ===========================================================================
  // Fetch-side invariants
  // ===========================================================================
  // The fetch proof closes by k-induction with these invariants, which tie
  // the transfer FIFO, the reservations, the prefetch queues and the checker
  // units to the models above. Here they hold at full size.
  localparam int unsigned CHECKERS_MAX =
      (DEC_CHECKERS > ENC_CHECKERS) ? DEC_CHECKERS : ENC_CHECKERS;
  localparam int unsigned LINES = QUEUE_DEPTH + CHECKERS_MAX + 2;
  localparam logic [1:0] CHECK_IDLE = 2'd0;
  localparam logic [1:0] CHECK_TEST = 2'd1;
  localparam logic [1:0] CHECK_QPP = 2'd2;

  typedef struct packed {
    ring_e              ring;
    ring_idx_t          first;
    logic [COUNT_W-1:0] count;
    logic               drop;
  } transfer_t;

  function automatic int checkers_of(input int ring);
    return (ring == int'(RING_DEC)) ? DEC_CHECKERS : ENC_CHECKERS;
  endfunction

  // ===========================================================================
  // Transfers by ring
  // ===========================================================================
  // Live transfers of a ring that are not dropped read on from CONS, each
  // from where the one before it ends. Dropped ones are always older and
  // hold their room in the prefetch queue until they end.
  transfer_t [TRANSFERS-1:0] xfer;
  int                        newest;
  int                        requested;
  ring_idx_t                 pushed;
  ring_idx_t                 ahead         [RINGS];
  ring_idx_t                 claimed       [RINGS];
  ring_idx_t                 window        [RINGS];
  ring_idx_t                 chain_offset  [TRANSFERS];
  logic      [TRANSFERS-1:0] live_expected;
  logic                      drop_order;
  read_t                     read_at       [TRANSFERS];

  always_comb begin
    logic kept_seen[RINGS];
    xfer          = transfer;
    newest        = (int'(xfer_tail) + TRANSFERS - 1) % TRANSFERS;
    requested     = int'(xfer_fill) - int'(desc_req_valid);
    pushed        = ring_idx_t'(xfer_beats) >> BEAT_W;
    ahead         = '{default: '0};
    claimed       = '{default: '0};
    chain_offset  = '{default: '0};
    live_expected = '0;
    drop_order    = 1'b1;
    kept_seen     = '{default: 1'b0};
    for (int ring = 0; ring < RINGS; ring++) begin
      window[ring] = (ring_prod[ring] - ring_cons[ring]) & ring_mask[ring];
    end

    for (int position = 0; position < TRANSFERS; position++) begin
      int   slot;
      logic ring;
      slot              = (int'(xfer_head) + position) % TRANSFERS;
      ring              = xfer[slot].ring;
      read_at[position] = position < reads.size() ? reads[position] : '0;
      if (position < int'(xfer_fill)) begin
        live_expected[slot] = 1'b1;
        claimed[ring] += ring_idx_t'(xfer[slot].count);
        if (position == 0 && !xfer[slot].drop) begin
          claimed[ring] -= pushed;
          ahead[ring]   -= pushed;
        end
        if (xfer[slot].drop) begin
          if (kept_seen[ring]) drop_order = 1'b0;
        end else begin
          chain_offset[slot] = ahead[ring];
          ahead[ring] += ring_idx_t'(xfer[slot].count);
          kept_seen[ring] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Consumed descriptors by stage
  // ===========================================================================
  // Oldest first, the consumed descriptors of a ring sit in its checker
  // units from the retire pick on, in the assembly register and in the
  // prefetch queue from its head. The one pushed last cycle is not in the
  // wait list yet and is taken from CONS_LAST.
  open_t       line          [RINGS][LINES];
  logic        in_stage      [RINGS];
  logic  [1:0] unit_state    [RINGS][CHECKERS_MAX];
  job_t        unit_job      [RINGS][CHECKERS_MAX];
  logic        unit_products [RINGS][CHECKERS_MAX];
  logic        unit_fails    [RINGS][CHECKERS_MAX];
  int          unit_line     [RINGS][CHECKERS_MAX];
  int          issue_pick    [RINGS];
  int          retire_pick   [RINGS];
  int          busy_units    [RINGS];
  logic        units_ordered [RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      in_stage[ring] = (capture[ring] && capture_last[ring]) || assembly_valid[ring];
      for (int position = 0; position < LINES; position++) begin
        if (position < int'(wait_count[ring])) begin
          line[ring][position] = (ring == int'(RING_DEC)) ? dec_wait[position] : enc_wait[position];
        end else begin
          line[ring][position] = '{
              index: cons_last[ring],
              failed: fetch_failed[ring].exists(cons_last[ring])
          };
        end
      end

      busy_units[ring]    = 0;
      units_ordered[ring] = issue_pick[ring] < checkers_of(ring) &&
          retire_pick[ring] < checkers_of(ring) &&
          issue_pick[ring] == (retire_pick[ring] + int'(checking[ring])) % checkers_of(ring);
      for (int unit = 0; unit < checkers_of(ring); unit++) begin
        unit_line[ring][unit] = (unit + checkers_of(ring) - retire_pick[ring]) % checkers_of(ring);
        if (unit_state[ring][unit] != CHECK_IDLE) busy_units[ring]++;
        if ((unit_state[ring][unit] != CHECK_IDLE) !=
            (unit_line[ring][unit] < int'(checking[ring]))) begin
          units_ordered[ring] = 1'b0;
        end
      end
    end
  end

  function automatic logic products_right(input k_t k, input logic [E_W-1:0] e,
                                          input logic [1:0] memory,
                                          input logic [K_W+4:0] k_times_20,
                                          input logic [E_W+4:0] e_times_19,
                                          input logic [K_W+2:0] k_times_5, input ncb_t ncb);
    return k_times_20 == (K_W + 5)'(k) * 20 && e_times_19 == (E_W + 5)'(e) * 19 &&
        k_times_5 == (K_W + 3)'(k) * 5 && ncb == ncb_of(k, memory);
  endfunction

  // The checker units are reached by name, because their number is a
  // parameter. Results latched in CHECK_TEST must match the job still held.
  for (genvar unit = 0; unit < DEC_CHECKERS; unit++) begin : g_dec_unit
    assign unit_state[RING_DEC][unit] = u_dec_ring.g_check[unit].u_check.state;
    assign unit_job[RING_DEC][unit] = u_dec_ring.g_check[unit].u_check.job;
    assign unit_products[RING_DEC][unit] = products_right(
        unit_job[RING_DEC][unit].k, unit_job[RING_DEC][unit].e, unit_job[RING_DEC][unit].memory,
        u_dec_ring.g_check[unit].u_check.k_times_20,
        u_dec_ring.g_check[unit].u_check.e_times_19, u_dec_ring.g_check[unit].u_check.k_times_5,
        u_dec_ring.g_check[unit].u_check.ncb);
    assign unit_fails[RING_DEC][unit] =
        u_dec_ring.g_check[unit].u_check.fail_reg == u_dec_ring.g_check[unit].u_check.fail &&
        u_dec_ring.g_check[unit].u_check.unsupported_reg ==
        u_dec_ring.g_check[unit].u_check.unsupported &&
        u_dec_ring.g_check[unit].u_check.qpp_wanted ==
        (u_dec_ring.g_check[unit].u_check.fail[FLD_ILV_MODE:1] == '0 &&
         unit_job[RING_DEC][unit].ilv_mode == ILV_QPP &&
         u_dec_ring.g_check[unit].u_check.qpp_range);
  end

  for (genvar unit = 0; unit < ENC_CHECKERS; unit++) begin : g_enc_unit
    assign unit_state[RING_ENC][unit] = u_enc_ring.g_check[unit].u_check.state;
    assign unit_job[RING_ENC][unit] = u_enc_ring.g_check[unit].u_check.job;
    assign unit_products[RING_ENC][unit] = products_right(
        unit_job[RING_ENC][unit].k, unit_job[RING_ENC][unit].e, unit_job[RING_ENC][unit].memory,
        u_enc_ring.g_check[unit].u_check.k_times_20,
        u_enc_ring.g_check[unit].u_check.e_times_19, u_enc_ring.g_check[unit].u_check.k_times_5,
        u_enc_ring.g_check[unit].u_check.ncb);
    assign unit_fails[RING_ENC][unit] =
        u_enc_ring.g_check[unit].u_check.fail_reg == u_enc_ring.g_check[unit].u_check.fail &&
        u_enc_ring.g_check[unit].u_check.unsupported_reg ==
        u_enc_ring.g_check[unit].u_check.unsupported &&
        u_enc_ring.g_check[unit].u_check.qpp_wanted ==
        (u_enc_ring.g_check[unit].u_check.fail[FLD_ILV_MODE:1] == '0 &&
         unit_job[RING_ENC][unit].ilv_mode == ILV_QPP &&
         u_enc_ring.g_check[unit].u_check.qpp_range);
  end

  assign issue_pick[RING_DEC]  = int'(u_dec_ring.issue_pick);
  assign retire_pick[RING_DEC] = int'(u_dec_ring.retire_pick);
  assign issue_pick[RING_ENC]  = int'(u_enc_ring.issue_pick);
  assign retire_pick[RING_ENC] = int'(u_enc_ring.retire_pick);

  // ===========================================================================
  // Transfer FIFO and reads
  // ===========================================================================
  a_xfer_fifo :
  assert property (int'(xfer_fill) <= TRANSFERS && transfer_live == live_expected &&
                   int'(xfer_tail) == (int'(xfer_head) + int'(xfer_fill)) % TRANSFERS &&
                   (!desc_req_valid || xfer_fill != '0))
  else $error("FAIL: transfer FIFO fill %0d, head %0d, tail %0d", xfer_fill, xfer_head, xfer_tail);

  a_xfer_drop :
  assert property (drop_order)
  else $error("FAIL: dropped transfer behind a kept one of its ring");

  a_xfer_beats :
  assert property (requested == 0 ? xfer_beats == '0 :
                   int'(xfer_beats) < int'(xfer[xfer_head].count) * DESC_BEATS)
  else $error("FAIL: beat %0d of a transfer of %0d", xfer_beats, xfer[xfer_head].count);

  a_read_model :
  assert property (reads.size() == requested && read_beat == int'(xfer_beats))
  else $error("FAIL: %0d reads in flight for %0d transfers", reads.size(), requested);

  a_read_request :
  assert property (desc_req_valid |->
                   desc_req_addr == ring_base[xfer[newest].ring] +
                                    ADDR_W'({xfer[newest].first, DESC_ALIGN_W'(0)}) &&
                   desc_req_len == DMA_LEN_W'({xfer[newest].count, DESC_ALIGN_W'(0)}) &&
                   req_count != '0 && req_offset + req_count <= req_window)
  else $error("FAIL: ring %0d read from %0d pending outside CONS to PROD", req_ring, req_first);

  for (genvar position = 0; position < TRANSFERS; position++) begin : g_read
    int read_slot;

    assign read_slot = (int'(xfer_head) + position) % TRANSFERS;

    a_read_order :
    assert property (position < requested |->
                     read_at[position].ring == xfer[read_slot].ring &&
                     read_at[position].first == xfer[read_slot].first)
    else $error("FAIL: read %0d in flight is not transfer %0d", position, position);
  end

  for (genvar slot = 0; slot < TRANSFERS; slot++) begin : g_transfer
    a_xfer_range :
    assert property (transfer_live[slot] |->
                     xfer[slot].count != '0 && xfer[slot].count <= COUNT_W'(BURST_DESCS) &&
                     (xfer[slot].first & ~ring_mask[xfer[slot].ring]) == '0 &&
                     int'(xfer[slot].first) + int'(xfer[slot].count) <=
                     int'(ring_mask[xfer[slot].ring]) + 1)
    else $error("FAIL: transfer of %0d from %0d leaves its ring", xfer[slot].count,
                xfer[slot].first);

    a_xfer_chain :
    assert property (transfer_live[slot] && !xfer[slot].drop |->
                     ((xfer[slot].first - ring_cons[xfer[slot].ring]) &
                      ring_mask[xfer[slot].ring]) ==
                     (chain_offset[slot] & ring_mask[xfer[slot].ring]))
    else $error("FAIL: transfer from %0d does not follow on from CONS", xfer[slot].first);
  end

  // ===========================================================================
  // Rings, queues and checker units
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_invariant
    a_fetch_ahead :
    assert property ((fetch_index[ring] & ~ring_mask[ring]) == '0 &&
                     ((fetch_index[ring] - ring_cons[ring]) & ring_mask[ring]) ==
                     (ahead[ring] & ring_mask[ring]) && ahead[ring] <= window[ring])
    else $error("FAIL: ring %0d fetch index %0d, CONS %0d, %0d ahead", ring, fetch_index[ring],
                ring_cons[ring], ahead[ring]);

    a_reserved :
    assert property (reserved[ring] <= ROOM_W'(QUEUE_DEPTH) &&
                     ring_idx_t'(reserved[ring]) == ring_idx_t'(entry_fill[ring]) + claimed[ring])
    else $error("FAIL: ring %0d reserves %0d for %0d queued and %0d in transfers", ring,
                reserved[ring], entry_fill[ring], claimed[ring]);

    a_reset_seen :
    assert property (reset_seen[ring] |-> ring_cons[ring] == '0 && fetch_index[ring] == '0)
    else $error("FAIL: ring %0d CONS or fetch index not zero after a ring reset", ring);

    a_queue_fill :
    assert property (entry_fill[ring] <= ENTRY_FILL_W'(QUEUE_DEPTH) &&
                     entry_tail[ring] == entry_head[ring] + ENTRY_W'(entry_fill[ring]))
    else $error("FAIL: ring %0d prefetch queue fill %0d, head %0d, tail %0d", ring,
                entry_fill[ring], entry_head[ring], entry_tail[ring]);

    a_reader :
    assert property (
        (!reading[ring] || entry_fill[ring] != '0) &&
        (!reading[ring] || !entry_err[ring][entry_head[ring]] || reader_beat[ring] == '0) &&
        (!capture_last[ring] || (capture[ring] && !reading[ring])) &&
        (!capture[ring] || capture_last[ring] ||
         (reading[ring] && reader_beat[ring] == capture_beat[ring] + 1'b1)) &&
        (!assembly_valid[ring] || (!reading[ring] && !capture[ring])) &&
        (!reading[ring] || reader_beat[ring] == '0 ||
         (assembly_index[ring] == entry_index[ring][entry_head[ring]] && !assembly_err[ring])))
    else $error("FAIL: ring %0d descriptor reader out of step", ring);

    a_check_count :
    assert property (int'(checking[ring]) == busy_units[ring] && units_ordered[ring])
    else $error("FAIL: ring %0d counts %0d checks, %0d units busy", ring, checking[ring],
                busy_units[ring]);

    a_held :
    assert property (int'(wait_count[ring]) + int'(consume[ring]) ==
                     int'(entry_fill[ring]) + int'(in_stage[ring]) + int'(checking[ring]))
    else $error("FAIL: ring %0d holds %0d consumed, %0d queued, %0d in checks", ring,
                wait_count[ring], entry_fill[ring], checking[ring]);

    a_push_room :
    assert property (requested != 0 && xfer[xfer_head].ring == ring_e'(ring) &&
                     !xfer[xfer_head].drop |->
                     entry_fill[ring] < ENTRY_FILL_W'(QUEUE_DEPTH))
    else $error("FAIL: ring %0d reads into a full prefetch queue", ring);

    a_assembly_index :
    assert property ((capture[ring] && (capture_beat[ring] != '0 || capture_last[ring])) ||
                     assembly_valid[ring] |->
                     assembly_index[ring] == line[ring][checking[ring]].index &&
                     (!assembly_err[ring] || line[ring][checking[ring]].failed))
    else $error("FAIL: ring %0d assembles %0d, expected %0d", ring, assembly_index[ring],
                line[ring][checking[ring]].index);

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      logic  [ENTRY_W-1:0] slot;
      open_t               owner;

      assign slot  = entry_head[ring] + ENTRY_W'(entry);
      assign owner = line[ring][int'(checking[ring])+int'(in_stage[ring])+entry];

      a_queue_index :
      assert property (ENTRY_FILL_W'(entry) < entry_fill[ring] |->
                       entry_index[ring][slot] == owner.index &&
                       (!entry_err[ring][slot] || owner.failed))
      else $error("FAIL: ring %0d queue entry %0d holds %0d, expected %0d", ring, entry,
                  entry_index[ring][slot], owner.index);
    end

    for (genvar unit = 0; unit < checkers_of(ring); unit++) begin : g_unit
      open_t owner;

      assign owner = line[ring][unit_line[ring][unit]];

      a_check_index :
      assert property (unit_state[ring][unit] != CHECK_IDLE |->
                       unit_job[ring][unit].ring_index == owner.index &&
                       (unit_job[ring][unit].status != ST_FETCH_ERR || owner.failed))
      else $error("FAIL: ring %0d checker %0d holds %0d, expected %0d", ring, unit,
                  unit_job[ring][unit].ring_index, owner.index);

      a_check_products :
      assert property (unit_state[ring][unit] inside {CHECK_TEST, CHECK_QPP} |->
                       unit_products[ring][unit])
      else $error("FAIL: ring %0d checker %0d products differ from its job", ring, unit);

      a_check_fails :
      assert property (unit_state[ring][unit] == CHECK_QPP |-> unit_fails[ring][unit])
      else $error("FAIL: ring %0d checker %0d results differ from its job", ring, unit);
    end
  end

  final $display("ptd_jq_order_chk: %0d records checked", retired);

endmodule

bind ptd_job_queue ptd_jq_order_chk #(
    .ENCODER_EN  (ENCODER_EN),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .BURST_DESCS (BURST_DESCS),
    .TRANSFERS   (TRANSFERS),
    .DEC_CHECKERS(DEC_CHECKERS),
    .ENC_CHECKERS(ENC_CHECKERS)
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
    .cpl_rsp_err    (cpl_wr.rsp_err),
    .fetch_index    (u_fetch.fetch_index),
    .reserved       (u_fetch.reserved),
    .transfer       (u_fetch.transfer),
    .transfer_live  (u_fetch.transfer_live),
    .xfer_head      (u_fetch.head),
    .xfer_tail      (u_fetch.tail),
    .xfer_fill      (u_fetch.fill),
    .xfer_beats     (u_fetch.beats),
    .entry_index    ({u_enc_ring.entry_index, u_dec_ring.entry_index}),
    .entry_err      ({u_enc_ring.entry_err, u_dec_ring.entry_err}),
    .entry_head     ({u_enc_ring.entry_head, u_dec_ring.entry_head}),
    .entry_tail     ({u_enc_ring.entry_tail, u_dec_ring.entry_tail}),
    .entry_fill     ({u_enc_ring.entry_fill, u_dec_ring.entry_fill}),
    .reading        ({u_enc_ring.reading, u_dec_ring.reading}),
    .reader_beat    ({u_enc_ring.read_beat, u_dec_ring.read_beat}),
    .capture        ({u_enc_ring.capture, u_dec_ring.capture}),
    .capture_beat   ({u_enc_ring.capture_beat, u_dec_ring.capture_beat}),
    .capture_last   ({u_enc_ring.capture_last, u_dec_ring.capture_last}),
    .assembly_valid ({u_enc_ring.assembly_valid, u_dec_ring.assembly_valid}),
    .assembly_index ({u_enc_ring.assembly_index, u_dec_ring.assembly_index}),
    .assembly_err   ({u_enc_ring.assembly_err, u_dec_ring.assembly_err}),
    .checking       ({u_enc_ring.checking, u_dec_ring.checking}),
    .ring_leave     (ring_valid & ring_ready)
);
