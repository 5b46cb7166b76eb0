// =============================================================================
// ptd_jq_fetch_chk.sv : fetch-side invariants of the job queue
// =============================================================================

module ptd_jq_fetch_chk
  import ptd_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH  = 16,
    parameter  int unsigned BURST_DESCS  = 8,
    parameter  int unsigned TRANSFERS    = 4,
    parameter  int unsigned DEC_CHECKERS = 2,
    parameter  int unsigned ENC_CHECKERS = 3,
    parameter  int unsigned LINES        = 21,
    localparam int unsigned COUNT_W      = $clog2(BURST_DESCS + 1),
    localparam int unsigned ROOM_W       = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned XFER_SLOT_W  = (TRANSFERS > 1) ? $clog2(TRANSFERS) : 1,
    localparam int unsigned XFER_FILL_W  = $clog2(TRANSFERS + 1),
    localparam int unsigned XFER_BEATS_W = $clog2(BURST_DESCS * DESC_BEATS),
    localparam int unsigned TRANSFER_W   = 1 + RING_IDX_W + COUNT_W + 1,
    localparam int unsigned ENTRY_W      = $clog2(QUEUE_DEPTH),
    localparam int unsigned ENTRY_FILL_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned BEAT_W       = $clog2(DESC_BEATS),
    localparam int unsigned HELD_W       = $clog2(QUEUE_DEPTH + DEC_CHECKERS + ENC_CHECKERS + 2),
    localparam int unsigned TALLY_W      = 32
) (
    input logic clk,
    input logic rst_n,

    // rings
    input addr_t     [1:0] ring_base,
    input ring_idx_t [1:0] ring_prod,
    input ring_idx_t [1:0] ring_cons,

    // descriptor requests
    input logic     desc_req_valid,
    input addr_t    desc_req_addr,
    input dma_len_t desc_req_len,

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

    // descriptor models, by ring
    input ring_idx_t [1:0]                             ring_mask,
    input ring_e                                       req_ring,
    input ring_idx_t [1:0]                             ring_req_first,
    input ring_idx_t [1:0]                             ring_req_count,
    input ring_idx_t [1:0]                             ring_req_offset,
    input ring_idx_t [1:0]                             ring_req_window,
    input logic      [1:0][  TALLY_W-1:0]              read_count,
    input logic      [1:0]                             read_head,
    input logic      [1:0][  TALLY_W-1:0]              read_beat,
    input ring_idx_t [1:0][TRANSFERS-1:0]              read_first,
    input logic      [1:0][TRANSFERS-1:0][TALLY_W-1:0] read_position,
    input logic      [1:0]                             reset_seen,
    input logic      [1:0]                             consume,
    input logic      [1:0][  TALLY_W-1:0]              wait_count,
    input ring_idx_t [1:0][    LINES-1:0]              line_index,
    input logic      [1:0][    LINES-1:0]              line_failed
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned CHECKERS_MAX =
      (DEC_CHECKERS > ENC_CHECKERS) ? DEC_CHECKERS : ENC_CHECKERS;
  localparam logic [1:0] CHECK_IDLE = 2'd0;
  localparam logic [1:0] CHECK_TEST = 2'd1;
  localparam logic [1:0] CHECK_QPP = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The fetch proof closes by k-induction with these invariants, which tie
  // the transfer FIFO, the reservations, the prefetch queues and the checker
  // units to the descriptor models. Here they hold at full size.
  typedef struct packed {
    logic      ring;
    ring_idx_t first;
  } read_t;

  typedef struct packed {
    ring_idx_t index;
    logic      failed;
  } open_t;

  // ===========================================================================
  // Reads in flight over both rings
  // ===========================================================================
  // Each ring model holds its own reads with their place in request order,
  // which puts the reads of both rings back into one list.
  ring_idx_t req_first;
  ring_idx_t req_count;
  ring_idx_t req_offset;
  ring_idx_t req_window;
  int        reads_in_flight;
  int        read_beat_now;
  read_t     read_at         [TRANSFERS];

  always_comb begin
    req_first = ring_req_first[req_ring];
    req_count = ring_req_count[req_ring];
    req_offset = ring_req_offset[req_ring];
    req_window = ring_req_window[req_ring];

    reads_in_flight = int'(read_count[RING_DEC]) + int'(read_count[RING_ENC]);
    read_beat_now = read_head[RING_ENC] ? int'(read_beat[RING_ENC]) :
        read_head[RING_DEC] ? int'(read_beat[RING_DEC]) : 0;

    read_at = '{default: '0};
    for (int ring = 0; ring < RINGS; ring++) begin
      for (int shown = 0; shown < TRANSFERS; shown++) begin
        if (shown < int'(read_count[ring]) && read_position[ring][shown] < TRANSFERS) begin
          read_at[read_position[ring][shown]] = '{ring: ring[0], first: read_first[ring][shown]};
        end
      end
    end
  end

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
  ring_idx_t                 ahead         [    RINGS];
  ring_idx_t                 claimed       [    RINGS];
  ring_idx_t                 window        [    RINGS];
  ring_idx_t                 chain_offset  [TRANSFERS];
  logic      [TRANSFERS-1:0] live_expected;
  logic                      drop_order;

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
      slot = (int'(xfer_head) + position) % TRANSFERS;
      ring = xfer[slot].ring;
      if (position < int'(xfer_fill)) begin
        live_expected[slot] = 1'b1;
        claimed[ring] += ring_idx_t'(xfer[slot].count);
        if (position == 0 && !xfer[slot].drop) begin
          claimed[ring] -= pushed;
          ahead[ring] -= pushed;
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
  // wait list yet, and the ring model ends each line with it.
  open_t       line         [RINGS] [       LINES];
  logic        in_stage     [RINGS];
  logic  [1:0] unit_state   [RINGS] [CHECKERS_MAX];
  job_t        unit_job     [RINGS] [CHECKERS_MAX];
  logic        unit_products[RINGS] [CHECKERS_MAX];
  logic        unit_fails   [RINGS] [CHECKERS_MAX];
  int          unit_line    [RINGS] [CHECKERS_MAX];
  int          issue_pick   [RINGS];
  int          retire_pick  [RINGS];
  int          busy_units   [RINGS];
  logic        units_ordered[RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      in_stage[ring] = (capture[ring] && capture_last[ring]) || assembly_valid[ring];
      for (int position = 0; position < LINES; position++) begin
        line[ring][position] = '{
            index: line_index[ring][position],
            failed: line_failed[ring][position]
        };
      end

      busy_units[ring] = 0;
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

  function automatic logic products_right(
      input k_t k, input logic [E_W-1:0] e, input logic [1:0] memory,
      input logic [K_W+4:0] k_times_20, input logic [E_W+4:0] e_times_19,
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
        unit_job[RING_DEC][unit].k,
        unit_job[RING_DEC][unit].e,
        unit_job[RING_DEC][unit].memory,
        u_dec_ring.g_check[unit].u_check.k_times_20,
        u_dec_ring.g_check[unit].u_check.e_times_19,
        u_dec_ring.g_check[unit].u_check.k_times_5,
        u_dec_ring.g_check[unit].u_check.ncb
    );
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
        unit_job[RING_ENC][unit].k,
        unit_job[RING_ENC][unit].e,
        unit_job[RING_ENC][unit].memory,
        u_enc_ring.g_check[unit].u_check.k_times_20,
        u_enc_ring.g_check[unit].u_check.e_times_19,
        u_enc_ring.g_check[unit].u_check.k_times_5,
        u_enc_ring.g_check[unit].u_check.ncb
    );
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
  assert property (reads_in_flight == requested && read_beat_now == int'(xfer_beats))
  else $error("FAIL: %0d reads in flight for %0d transfers", reads_in_flight, requested);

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
    else
      $error("FAIL: transfer of %0d from %0d leaves its ring", xfer[slot].count, xfer[slot].first);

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
    else
      $error(
          "FAIL: ring %0d fetch index %0d, CONS %0d, %0d ahead",
          ring,
          fetch_index[ring],
          ring_cons[ring],
          ahead[ring]
      );

    a_reserved :
    assert property (reserved[ring] <= ROOM_W'(QUEUE_DEPTH) &&
                     ring_idx_t'(reserved[ring]) == ring_idx_t'(entry_fill[ring]) + claimed[ring])
    else
      $error(
          "FAIL: ring %0d reserves %0d for %0d queued and %0d in transfers",
          ring,
          reserved[ring],
          entry_fill[ring],
          claimed[ring]
      );

    a_reset_seen :
    assert property (reset_seen[ring] |-> ring_cons[ring] == '0 && fetch_index[ring] == '0)
    else $error("FAIL: ring %0d CONS or fetch index not zero after a ring reset", ring);

    a_queue_fill :
    assert property (entry_fill[ring] <= ENTRY_FILL_W'(QUEUE_DEPTH) &&
                     entry_tail[ring] == entry_head[ring] + ENTRY_W'(entry_fill[ring]))
    else
      $error(
          "FAIL: ring %0d prefetch queue fill %0d, head %0d, tail %0d",
          ring,
          entry_fill[ring],
          entry_head[ring],
          entry_tail[ring]
      );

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
    else
      $error(
          "FAIL: ring %0d counts %0d checks, %0d units busy", ring, checking[ring], busy_units[ring]
      );

    a_held :
    assert property (int'(wait_count[ring]) + int'(consume[ring]) ==
                     int'(entry_fill[ring]) + int'(in_stage[ring]) + int'(checking[ring]))
    else
      $error(
          "FAIL: ring %0d holds %0d consumed, %0d queued, %0d in checks",
          ring,
          wait_count[ring],
          entry_fill[ring],
          checking[ring]
      );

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
    else
      $error(
          "FAIL: ring %0d assembles %0d, expected %0d",
          ring,
          assembly_index[ring],
          line[ring][checking[ring]].index
      );

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      logic  [ENTRY_W-1:0] slot;
      open_t               owner;

      assign slot  = entry_head[ring] + ENTRY_W'(entry);
      assign owner = line[ring][int'(checking[ring])+int'(in_stage[ring])+entry];

      a_queue_index :
      assert property (ENTRY_FILL_W'(entry) < entry_fill[ring] |->
                       entry_index[ring][slot] == owner.index &&
                       (!entry_err[ring][slot] || owner.failed))
      else
        $error(
            "FAIL: ring %0d queue entry %0d holds %0d, expected %0d",
            ring,
            entry,
            entry_index[ring][slot],
            owner.index
        );
    end

    for (genvar unit = 0; unit < checkers_of(ring); unit++) begin : g_unit
      open_t owner;

      assign owner = line[ring][unit_line[ring][unit]];

      a_check_index :
      assert property (unit_state[ring][unit] != CHECK_IDLE |->
                       unit_job[ring][unit].ring_index == owner.index &&
                       (unit_job[ring][unit].status != ST_FETCH_ERR || owner.failed))
      else
        $error(
            "FAIL: ring %0d checker %0d holds %0d, expected %0d",
            ring,
            unit,
            unit_job[ring][unit].ring_index,
            owner.index
        );

      a_check_products :
      assert property (unit_state[ring][unit] inside {CHECK_TEST, CHECK_QPP} |->
                       unit_products[ring][unit])
      else $error("FAIL: ring %0d checker %0d products differ from its job", ring, unit);

      a_check_fails :
      assert property (unit_state[ring][unit] == CHECK_QPP |-> unit_fails[ring][unit])
      else $error("FAIL: ring %0d checker %0d results differ from its job", ring, unit);
    end
  end

endmodule
