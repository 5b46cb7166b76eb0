// =============================================================================
// ptd_jq_desc_model.sv : descriptor reads and consumed jobs of one ring
// =============================================================================

module ptd_jq_desc_model
  import ptd_pkg::*;
#(
    parameter  ring_e       RING    = RING_DEC,
    parameter  int unsigned LINES   = 21,
    parameter  int unsigned SHOWN   = 4,
    localparam int unsigned TALLY_W = 32
) (
    input logic clk,
    input logic rst_n,

    // ring registers
    input addr_t                       ring_base,
    input logic                        ring_reset,
    input logic      [RING_LOG2_W-1:0] ring_size,
    input ring_idx_t                   ring_prod,
    input ring_idx_t                   ring_cons,

    // descriptor reads of both rings
    input ring_e    req_ring,
    input logic     desc_req_valid,
    input logic     desc_req_ready,
    input addr_t    desc_req_addr,
    input dma_len_t desc_req_len,
    input logic     desc_data_valid,
    input logic     desc_data_ready,
    input logic     desc_data_last,
    input logic     desc_data_err,

    // jobs out of the checkers, records passed by CPL_PROD
    input logic leave,
    input logic retire,

    // ring and request
    output ring_idx_t mask,
    output ring_idx_t req_first,
    output ring_idx_t req_count,
    output ring_idx_t req_offset,
    output ring_idx_t req_window,

    // reads in flight
    output logic      [TALLY_W-1:0]              read_count,
    output logic                                 read_head,
    output logic      [TALLY_W-1:0]              read_beat,
    output ring_idx_t [  SHOWN-1:0]              read_first,
    output logic      [  SHOWN-1:0][TALLY_W-1:0] read_position,

    // CONS
    output ring_idx_t cons_last,
    output ring_idx_t prod_last,
    output ring_idx_t cons_step,
    output logic      reset_seen,
    output logic      consume,

    // consumed, record not yet passed
    output logic      [TALLY_W-1:0] open_count,
    output ring_idx_t               open_index,
    output logic                    open_failed,
    output logic      [TALLY_W-1:0] open_age,

    // consumed, not yet out of the checkers
    output logic      [TALLY_W-1:0] wait_count,
    output ring_idx_t [  LINES-1:0] line_index,
    output logic      [  LINES-1:0] line_failed
);

  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);

  typedef struct packed {
    ring_idx_t index;
    logic      failed;
  } open_t;

  // Beats return in request order over both rings, so every read carries its
  // place in that order and both models count every request and every end.
  typedef struct packed {
    logic [TALLY_W-1:0] order;
    ring_idx_t          first;
  } read_t;

  read_t               reads       [         $];
  open_t               opened      [         $];
  open_t               waits       [         $];
  logic                fetch_failed[ring_idx_t];

  logic  [TALLY_W-1:0] issued;
  logic  [TALLY_W-1:0] ended;
  open_t               pending;

  // ===========================================================================
  // Request decode
  // ===========================================================================
  always_comb begin
    mask       = ~(RING_IDX_W'('1) << ring_size);
    req_first  = ring_idx_t'((desc_req_addr - ring_base) >> DESC_ALIGN_W);
    req_count  = ring_idx_t'(desc_req_len >> DESC_ALIGN_W);
    req_offset = (req_first - ring_cons) & mask;
    req_window = (ring_prod - ring_cons) & mask;
  end

  // ===========================================================================
  // Model views
  // ===========================================================================
  // The descriptor CONS passes this cycle follows the wait list, so the line
  // of consumed descriptors ends with it.
  always_comb begin
    read_count = TALLY_W'(reads.size());
    read_head  = reads.size() != 0 && reads[0].order == ended;
    for (int position = 0; position < SHOWN; position++) begin
      if (position < reads.size()) begin
        read_first[position]    = reads[position].first;
        read_position[position] = reads[position].order - ended;
      end else begin
        read_first[position]    = '0;
        read_position[position] = '1;
      end
    end

    cons_step   = (ring_cons - cons_last) & mask;
    consume     = !reset_seen && cons_step != '0;
    pending     = '{index: cons_last, failed: fetch_failed.exists(cons_last)};

    open_count  = TALLY_W'(opened.size());
    open_index  = opened.size() != 0 ? opened[0].index : '0;
    open_failed = opened.size() != 0 && opened[0].failed;

    wait_count  = TALLY_W'(waits.size());
    for (int position = 0; position < LINES; position++) begin
      if (position < waits.size()) begin
        line_index[position]  = waits[position].index;
        line_failed[position] = waits[position].failed;
      end else begin
        line_index[position]  = pending.index;
        line_failed[position] = pending.failed;
      end
    end
  end

  // ===========================================================================
  // Model update
  // ===========================================================================
  // A failed beat marks the descriptor that holds it. A descriptor is
  // consumed when CONS steps past it, and a ring reset moves CONS to zero
  // without consuming anything.
  always_ff @(posedge clk) begin
    logic      [TALLY_W-1:0] taken;
    ring_idx_t               slot;
    open_t                   entry;
    logic                    beat_failed;
    if (!rst_n) begin
      issued     <= '0;
      ended      <= '0;
      read_beat  <= '0;
      cons_last  <= '0;
      prod_last  <= '0;
      reset_seen <= 1'b0;
      open_age   <= '0;
      reads.delete();
      opened.delete();
      waits.delete();
      fetch_failed.delete();
    end else begin
      // descriptor reads
      taken       = issued + TALLY_W'(desc_req_valid && desc_req_ready);
      beat_failed = 1'b0;
      if (desc_req_valid && desc_req_ready && req_ring == RING) begin
        reads.push_back('{order: issued, first: req_first});
      end
      issued <= taken;
      if (desc_data_valid && desc_data_ready && taken != ended) begin
        if (reads.size() != 0 && reads[0].order == ended) begin
          slot = (reads[0].first + ring_idx_t'(read_beat / DESC_BEATS)) & mask;
          beat_failed = desc_data_err;
          if (desc_data_last) begin
            void'(reads.pop_front());
            read_beat <= '0;
          end else begin
            read_beat <= read_beat + 1'b1;
          end
        end
        if (desc_data_last) ended <= ended + 1'b1;
      end

      // consumed descriptors
      cons_last  <= ring_cons;
      prod_last  <= ring_prod;
      reset_seen <= ring_reset;
      if (opened.size() == 0 || retire) open_age <= '0;
      else open_age <= open_age + 1'b1;
      if (consume) begin
        entry = '{index: cons_last, failed: fetch_failed.exists(cons_last)};
        opened.push_back(entry);
        waits.push_back(entry);
        fetch_failed.delete(cons_last);
      end
      if (ring_reset) fetch_failed.delete();

      // A failed beat in the cycle of a clear is kept, so its mark goes in
      // after the clears. It is a blocking write because Verilator takes no
      // nonblocking write to an associative array.
      /* verilator lint_off BLKSEQ */
      if (beat_failed) fetch_failed[slot] = 1'b1;
      /* verilator lint_on BLKSEQ */

      // jobs out of the checkers, records passed
      if (leave && waits.size() != 0) void'(waits.pop_front());
      if (retire && opened.size() != 0) void'(opened.pop_front());
    end
  end

endmodule
