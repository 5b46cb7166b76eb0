// =============================================================================
// ptd_jq_fetch.sv : descriptor read-ahead for both rings
// =============================================================================

module ptd_jq_fetch
  import ptd_pkg::*;
#(
    parameter  int unsigned RINGS       = 2,
    parameter  int unsigned QUEUE_DEPTH = 16,
    parameter  int unsigned BURST_DESCS = 8,
    parameter  int unsigned TRANSFERS   = 4,
    localparam int unsigned ROOM_W      = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned COUNT_W     = $clog2(BURST_DESCS + 1)
) (
    input logic clk,
    input logic rst_n,

    // ring registers
    input  addr_t     [RINGS-1:0]                  ring_base,
    input  logic      [RINGS-1:0][RING_LOG2_W-1:0] ring_size,
    input  logic      [RINGS-1:0]                  ring_enable,
    input  ring_idx_t [RINGS-1:0]                  ring_prod,
    input  logic      [RINGS-1:0]                  ring_reset,
    output ring_idx_t [RINGS-1:0]                  ring_cons,
    output logic      [RINGS-1:0]                  ring_active,

    ptd_dma_rd_if.client desc_rd,

    // beats into the prefetch queues
    output logic      [RINGS-1:0] beat_valid,
    output logic      [      1:0] beat_number,
    output beat_t                 beat_data,
    output logic      [RINGS-1:0] push_valid,
    output ring_idx_t             push_index,
    output logic                  push_err,
    output logic      [      1:0] push_resp,
    input  logic      [RINGS-1:0] queue_pop,

    // transfer events
    output logic                    issue,
    output ring_e                   issue_ring,
    output ring_idx_t               issue_first,
    output logic      [COUNT_W-1:0] issue_count,
    output logic                    release_valid,
    output logic      [COUNT_W-1:0] release_count
);

  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned XFER_BEATS_W = $clog2(BURST_DESCS * DESC_BEATS);
  localparam int unsigned SLOT_W = (TRANSFERS > 1) ? $clog2(TRANSFERS) : 1;
  localparam int unsigned FILL_W = $clog2(TRANSFERS + 1);

  typedef struct packed {
    ring_e              ring;
    ring_idx_t          first;
    logic [COUNT_W-1:0] count;
    logic               drop;
  } transfer_t;

  // ===========================================================================
  // Transfer FIFO
  // ===========================================================================
  transfer_t [TRANSFERS-1:0] transfer;
  logic      [TRANSFERS-1:0] transfer_live;
  logic      [   SLOT_W-1:0] head;
  logic      [   SLOT_W-1:0] tail;
  logic      [   FILL_W-1:0] fill;
  transfer_t                 current;

  assign current = transfer[head];

  // ===========================================================================
  // Ring-size masks
  // ===========================================================================
  // Registered to keep the SIZE registers off the decision and push paths.
  // Each is loaded in every cycle, reset included, and lags its SIZE by one
  // cycle. SIZE is written only while its ring is neither enabled nor active,
  // and the ring cannot be enabled in the cycle after that write or a reset.
  ring_idx_t [RINGS-1:0] size_mask;

  always_ff @(posedge clk) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      size_mask[ring] <= ~(RING_IDX_W'('1) << ring_size[ring]);
    end
  end

  // ===========================================================================
  // Transfer decision
  // ===========================================================================
  ring_idx_t [RINGS-1:0]              fetch_index;
  logic      [RINGS-1:0][ ROOM_W-1:0] reserved;
  logic      [RINGS-1:0][COUNT_W-1:0] ring_count;
  logic      [RINGS-1:0]              ring_ready;
  logic      [RINGS-1:0]              rewind;
  ring_e                              last_ring;
  ring_e                              next_ring;
  logic                               req_pending;
  logic                               decide;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      automatic ring_idx_t waiting = (ring_prod[ring] - fetch_index[ring]) & size_mask[ring];
      automatic ring_idx_t to_end = (~fetch_index[ring] & size_mask[ring]) + 1'b1;
      automatic ring_idx_t count = RING_IDX_W'(BURST_DESCS);
      if (waiting < count) count = waiting;
      if (to_end < count) count = to_end;
      ring_count[ring] = COUNT_W'(count);
      ring_ready[ring] = ring_enable[ring] && waiting != '0 && !ring_reset[ring] && !rewind[ring] &&
          (ROOM_W + 1)'(reserved[ring]) + (ROOM_W + 1)'(count) <= (ROOM_W + 1)'(QUEUE_DEPTH);
    end

    // alternate when both rings can be read
    if (ring_ready[RING_DEC] && ring_ready[RING_ENC]) begin
      next_ring = (last_ring == RING_DEC) ? RING_ENC : RING_DEC;
    end else begin
      next_ring = ring_ready[RING_ENC] ? RING_ENC : RING_DEC;
    end
  end

  assign decide = (|ring_ready) && fill != FILL_W'(TRANSFERS) &&
      (!req_pending || desc_rd.req_ready);

  assign issue = decide;
  assign issue_ring = next_ring;
  assign issue_first = fetch_index[next_ring];
  assign issue_count = ring_count[next_ring];

  // ===========================================================================
  // Returned beats
  // ===========================================================================
  logic      [XFER_BEATS_W-1:0] beats;
  logic                         beat_take;
  logic                         beat_keep;
  logic                         desc_end;
  logic                         fail;
  logic      [     COUNT_W-1:0] desc_number;
  logic      [     COUNT_W-1:0] pushed;
  ring_idx_t                    fail_next;
  ring_idx_t                    current_mask;

  assign beat_take    = desc_rd.data_valid && desc_rd.data_ready;
  assign beat_keep    = beat_take && !current.drop;
  assign fail         = beat_keep && desc_rd.data_err;
  assign desc_end     = beat_keep && !desc_rd.data_err && beats[BEAT_W-1:0] == '1;
  assign desc_number  = COUNT_W'(beats >> BEAT_W);
  assign current_mask = size_mask[current.ring];
  assign push_index   = (current.first + RING_IDX_W'(desc_number)) & current_mask;
  assign fail_next    = (push_index + 1'b1) & current_mask;

  // Descriptors the transfer put into its queue, counting this beat
  assign pushed       = current.drop ? '0 : desc_number + COUNT_W'(desc_end || fail);

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      beat_valid[ring] = beat_keep && !desc_rd.data_err && current.ring == ring_e'(ring);
      push_valid[ring] = (desc_end || fail) && current.ring == ring_e'(ring);
      rewind[ring]     = fail && current.ring == ring_e'(ring);
    end
  end

  assign beat_number   = beats[BEAT_W-1:0];
  assign beat_data     = desc_rd.data;
  assign push_err      = desc_rd.data_err;
  assign push_resp     = desc_rd.data_resp;

  assign release_valid = beat_take && desc_rd.data_last;
  assign release_count = current.count - pushed;

  // ===========================================================================
  // Ring state
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index <= '0;
      ring_cons   <= '0;
      reserved    <= '0;
      last_ring   <= RING_ENC;
      beats       <= '0;
    end else begin
      if (decide) last_ring <= next_ring;

      if (beat_take) beats <= desc_rd.data_last ? '0 : beats + 1'b1;

      for (int ring = 0; ring < RINGS; ring++) begin
        automatic logic [ROOM_W-1:0] room_add = '0;
        automatic logic [ROOM_W-1:0] room_sub = ROOM_W'(queue_pop[ring]);

        // A base or size write is held off while a read of the ring is in
        // flight, so the reset never meets an advance of the same ring.
        if (ring_reset[ring]) begin
          fetch_index[ring] <= '0;
          ring_cons[ring]   <= '0;
        end else begin
          if (rewind[ring]) begin
            fetch_index[ring] <= fail_next;
          end else if (decide && next_ring == ring_e'(ring)) begin
            fetch_index[ring] <= (fetch_index[ring] + RING_IDX_W'(ring_count[ring])) &
                size_mask[ring];
          end
          if (push_valid[ring]) ring_cons[ring] <= (ring_cons[ring] + 1'b1) & size_mask[ring];
        end

        if (decide && next_ring == ring_e'(ring)) room_add = ROOM_W'(ring_count[ring]);
        if (release_valid && current.ring == ring_e'(ring)) begin
          room_sub = room_sub + ROOM_W'(release_count);
        end
        reserved[ring] <= reserved[ring] + room_add - room_sub;
      end
    end
  end

  // ===========================================================================
  // Transfer FIFO update
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head          <= '0;
      tail          <= '0;
      fill          <= '0;
      transfer_live <= '0;
    end else begin
      // a failed beat discards the younger reads of its ring
      for (int slot = 0; slot < TRANSFERS; slot++) begin
        if (fail && transfer_live[slot] && transfer[slot].ring == current.ring) begin
          transfer[slot].drop <= 1'b1;
        end
      end

      if (decide) begin
        transfer[tail].ring  <= next_ring;
        transfer[tail].first <= fetch_index[next_ring];
        transfer[tail].count <= ring_count[next_ring];
        transfer[tail].drop  <= 1'b0;
        transfer_live[tail]  <= 1'b1;
        tail                 <= (tail == SLOT_W'(TRANSFERS - 1)) ? '0 : tail + 1'b1;
      end
      if (release_valid) begin
        transfer_live[head] <= 1'b0;
        head                <= (head == SLOT_W'(TRANSFERS - 1)) ? '0 : head + 1'b1;
      end
      fill <= fill + FILL_W'(decide) - FILL_W'(release_valid);
    end
  end

  always_comb begin
    ring_active = '0;
    for (int slot = 0; slot < TRANSFERS; slot++) begin
      if (transfer_live[slot]) ring_active[transfer[slot].ring] = 1'b1;
    end
  end

  // ===========================================================================
  // Request
  // ===========================================================================
  addr_t    req_addr;
  dma_len_t req_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pending <= 1'b0;
    end else if (decide) begin
      req_pending <= 1'b1;
    end else if (desc_rd.req_ready) begin
      req_pending <= 1'b0;
    end
  end

  // Both rings' addresses are formed in parallel, so the decision only
  // selects one and the 48-bit add stays off the decision path
  addr_t [RINGS-1:0] ring_addr;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_addr[ring] = ring_base[ring] + ADDR_W'({fetch_index[ring], DESC_ALIGN_W'(0)});
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      req_addr <= ring_addr[next_ring];
      req_len  <= DMA_LEN_W'({ring_count[next_ring], DESC_ALIGN_W'(0)});
    end
  end

  assign desc_rd.req_valid  = rst_n && req_pending;
  assign desc_rd.req_addr   = req_addr;
  assign desc_rd.req_len    = req_len;

  // Room for every requested descriptor is reserved, so data never waits
  assign desc_rd.data_ready = rst_n;

  // Descriptor reads are whole beats, so the byte count carries nothing
  logic unused_bytes;
  assign unused_bytes = ^desc_rd.data_bytes;

endmodule
