// =============================================================================
// ptd_dma_burst_gen.sv : DMA client transfer slots and burst issue
// =============================================================================

module ptd_dma_burst_gen
  import ptd_pkg::*;
#(
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned MAX_BURSTS = 8,
    parameter int unsigned SLOT_W     = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    parameter int unsigned USED_W     = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Client request and slot allocation
    input  logic                  req_valid,
    output logic                  req_ready,
    input  addr_t                 req_addr,
    input  dma_len_t              req_len,
    output logic                  accept,
    output logic     [SLOT_W-1:0] alloc_slot,
    input  logic                  release_slot,
    output logic     [USED_W-1:0] used,

    // Geometry of each slot
    output logic [DMA_XFER_W-1:0] slot_client_beats[SLOTS],
    output logic [BEAT_OFS_W-1:0] slot_shift       [SLOTS],
    output logic                  slot_extra       [SLOTS],

    // Status of each slot
    output logic [     SLOTS-1:0] slot_failed,
    output logic [           1:0] slot_resp  [SLOTS],
    output logic [DMA_XFER_W-1:0] slot_rows  [SLOTS],
    output logic [     SLOTS-1:0] slot_issued,
    output logic [     SLOTS-1:0] slot_idle,

    // Burst request to the arbiter
    input  logic                    issue_room,
    input  logic                    issue_stop,
    input  logic                    flush,
    output logic                    issue_valid,
    output addr_t                   issue_addr,
    output logic  [  AXI_LEN_W-1:0] issue_len,
    output logic  [DMA_BURST_W-1:0] issue_beats,
    output logic                    issue_last,
    input  logic                    issue_grant,
    output logic                    issue_active,
    output logic  [     SLOT_W-1:0] issue_slot,
    output logic                    issue_failed,
    output logic                    issue_load,

    // Burst tags and their returns
    input  logic              tag_pop,
    output logic [SLOT_W-1:0] tag_slot,
    output logic              tag_empty,
    input  logic              fail_valid,
    input  logic [       1:0] fail_resp,
    input  logic              close_valid,
    input  logic [SLOT_W-1:0] close_slot,
    input  logic              row_valid,
    input  logic [SLOT_W-1:0] row_slot
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;
  localparam int unsigned XFER_W = DMA_XFER_W;
  localparam int unsigned SPAN_W = DMA_LEN_W + 1;
  localparam int unsigned BURST_W = DMA_BURST_W;
  localparam int unsigned PAGE_W = DMA_PAGE_W;
  localparam int unsigned OPEN_W = $clog2(MAX_BURSTS + 1);

  typedef logic [XFER_W-1:0] xfer_beats_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ===========================================================================
  // Transfer table
  // ===========================================================================
  logic                          req_ready_q;
  logic        [     USED_W-1:0] used_q;
  logic        [     USED_W-1:0] used_next;
  slot_t                         alloc_ptr_q;

  logic        [ BEAT_OFS_W-1:0] start_lane;
  xfer_beats_t                   mem_beats;
  xfer_beats_t                   client_beats;

  logic        [BEAT_ADDR_W-1:0] slot_beat_addr[SLOTS];
  xfer_beats_t                   slot_mem_beats[SLOTS];
  logic        [    BURST_W-1:0] slot_first    [SLOTS];

  // Memory beats span the start offset, client beats do not
  assign accept = req_valid && req_ready_q;
  assign start_lane = req_addr[BEAT_OFS_W-1:0];
  assign mem_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(start_lane) + SPAN_W'(BEAT_BYTES - 1))
                             >> BEAT_OFS_W);
  assign client_beats = XFER_W'((SPAN_W'(req_len) + SPAN_W'(BEAT_BYTES - 1)) >> BEAT_OFS_W);

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_beat_addr[alloc_ptr_q]    <= req_addr[ADDR_W-1:BEAT_OFS_W];
      slot_mem_beats[alloc_ptr_q]    <= mem_beats;
      slot_client_beats[alloc_ptr_q] <= client_beats;
      slot_first[alloc_ptr_q]        <= dma_burst_length(mem_beats, req_addr[BEAT_OFS_W+:PAGE_W]);
      slot_shift[alloc_ptr_q]        <= start_lane;
      slot_extra[alloc_ptr_q]        <= (mem_beats != client_beats);
    end
  end

  assign used_next = used_q + USED_W'(accept) - USED_W'(release_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q      <= '0;
      alloc_ptr_q <= '0;
      req_ready_q <= 1'b0;
    end else begin
      used_q      <= used_next;
      req_ready_q <= (used_next < USED_W'(SLOTS));
      if (accept) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  assign req_ready  = req_ready_q;
  assign alloc_slot = alloc_ptr_q;
  assign used       = used_q;

  // ===========================================================================
  // Burst issue
  // ===========================================================================
  logic                          iss_valid_q;
  slot_t                         iss_slot_q;
  slot_t                         load_ptr_q;
  logic        [     USED_W-1:0] to_load_q;
  logic        [BEAT_ADDR_W-1:0] next_beat_q;
  xfer_beats_t                   beats_left_q;
  logic        [    BURST_W-1:0] burst_q;
  logic                          last_q;

  logic                          iss_end;
  xfer_beats_t                   beats_rest;
  logic        [    BURST_W-1:0] burst_next;

  // The grant arrives late in the cycle. Kept apart, the sum is ready before
  // it, and synthesis cannot fold the grant into the carry chain.
  (* keep *)
  logic        [BEAT_ADDR_W-1:0] next_beat_sum;

  logic        [      SLOTS-1:0] slot_failed_q;

  // A failed transfer issues no further burst. A failing beat or response
  // holds the request for one cycle, because the failure reaches
  // slot_failed_q only in the next cycle.
  assign issue_failed  = slot_failed_q[iss_slot_q];
  assign iss_end       = (issue_grant && last_q) || issue_stop;
  assign issue_load    = (to_load_q != '0) && (!iss_valid_q || iss_end);
  assign beats_rest    = beats_left_q - XFER_W'(burst_q);
  assign next_beat_sum = next_beat_q + BEAT_ADDR_W'(burst_q);
  assign burst_next    = dma_burst_length(beats_rest, next_beat_sum[PAGE_W-1:0]);

  assign issue_valid   = iss_valid_q && !issue_failed && !fail_valid && !flush && issue_room;
  assign issue_addr    = {next_beat_q, {BEAT_OFS_W{1'b0}}};
  assign issue_len     = AXI_LEN_W'(burst_q - 1'b1);
  assign issue_beats   = burst_q;
  assign issue_last    = last_q;

  assign issue_active  = iss_valid_q;
  assign issue_slot    = iss_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
      iss_slot_q  <= '0;
      load_ptr_q  <= '0;
      to_load_q   <= '0;
    end else begin
      to_load_q <= to_load_q + USED_W'(accept) - USED_W'(issue_load);
      if (issue_load) begin
        iss_valid_q <= 1'b1;
        iss_slot_q  <= load_ptr_q;
        load_ptr_q  <= load_ptr_q + 1'b1;
      end else if (iss_end) begin
        iss_valid_q <= 1'b0;
      end
    end
  end

  // The next burst length is ready in the cycle after a grant
  always_ff @(posedge clk) begin
    if (issue_load) begin
      next_beat_q  <= slot_beat_addr[load_ptr_q];
      beats_left_q <= slot_mem_beats[load_ptr_q];
      burst_q      <= slot_first[load_ptr_q];
      last_q       <= (slot_mem_beats[load_ptr_q] == XFER_W'(slot_first[load_ptr_q]));
    end else if (issue_grant) begin
      next_beat_q  <= next_beat_sum;
      beats_left_q <= beats_rest;
      burst_q      <= burst_next;
      last_q       <= (beats_rest == XFER_W'(burst_next));
    end
  end

  // ===========================================================================
  // Burst tags
  // ===========================================================================
  // Returns of one ID come back in order, so the oldest open burst owns each
  // beat or response.

  // Occupancy is bounded by the open-burst limit and checked on the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OPEN_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ptd_dma_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(MAX_BURSTS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_grant),
      .push_data(iss_slot_q),
      .pop      (tag_pop),
      .head     (tag_slot),
      .empty    (tag_empty),
      .count    (tag_count)
  );

  // ===========================================================================
  // Per-slot status
  // ===========================================================================
  // The first failure of a slot keeps its response code
  logic        [       1:0] slot_resp_q   [SLOTS];
  logic        [ SLOTS-1:0] slot_issued_q;
  xfer_beats_t              slot_rows_q   [SLOTS];
  logic        [OPEN_W-1:0] slot_open_q   [SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_failed_q <= '0;
      slot_issued_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_resp_q[s] <= RESP_OKAY;
        slot_rows_q[s] <= '0;
        slot_open_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (accept && alloc_ptr_q == slot_t'(s)) begin
          slot_failed_q[s] <= 1'b0;
          slot_issued_q[s] <= 1'b0;
          slot_resp_q[s]   <= RESP_OKAY;
          slot_rows_q[s]   <= '0;
        end else begin
          // A stop ends the transfer at issue unwritten, answered with OKAY
          if (flush && iss_valid_q && !slot_failed_q[s] && iss_slot_q == slot_t'(s)) begin
            slot_failed_q[s] <= 1'b1;
            slot_resp_q[s]   <= RESP_OKAY;
          end
          if (fail_valid && !slot_failed_q[s] && tag_slot == slot_t'(s)) begin
            slot_failed_q[s] <= 1'b1;
            slot_resp_q[s]   <= fail_resp;
          end
          if (iss_valid_q && iss_end && iss_slot_q == slot_t'(s)) begin
            slot_issued_q[s] <= 1'b1;
          end
          if (row_valid && row_slot == slot_t'(s)) begin
            slot_rows_q[s] <= slot_rows_q[s] + 1'b1;
          end
        end
        slot_open_q[s] <= slot_open_q[s]
            + OPEN_W'(issue_grant && iss_slot_q == slot_t'(s))
            - OPEN_W'(close_valid && close_slot == slot_t'(s));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_idle[s] = (slot_open_q[s] == '0);
    end
  end

  assign slot_failed = slot_failed_q;
  assign slot_resp   = slot_resp_q;
  assign slot_rows   = slot_rows_q;
  assign slot_issued = slot_issued_q;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (SLOTS < 2 || !is_pow2(SLOTS)) begin : g_slots_check
    $error("SLOTS must be a power of two, at least 2");
  end

endmodule
