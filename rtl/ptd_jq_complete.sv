// =============================================================================
// ptd_jq_complete.sv : completion record writer
// =============================================================================

module ptd_jq_complete
  import ptd_pkg::*;
#(
    parameter int unsigned SOURCES       = 3,
    parameter int unsigned CPL_SLOTS     = 16,
    parameter int unsigned CPL_BURST     = 8,
    parameter int unsigned CPL_TRANSFERS = 4
) (
    input logic clk,
    input logic rst_n,

    // finished jobs, any interleaving between sources
    input  logic [SOURCES-1:0] done_valid,
    output logic [SOURCES-1:0] done_ready,
    input  job_t [SOURCES-1:0] done_job,

    // completion ring
    input  addr_t                       cpl_base,
    input  logic      [RING_LOG2_W-1:0] cpl_size,
    input  ring_idx_t                   cpl_cons,
    input  logic                        cpl_reset,
    output ring_idx_t                   cpl_prod,

    // record write error
    output logic            cpl_err_valid,
    output logic      [1:0] cpl_err_resp,
    output ring_idx_t       cpl_err_index,
    input  logic            cpl_err_clear,

    // one strobe per record that reached memory
    output logic      record_done,
    output logic      record_error,
    output ring_idx_t record_index,

    // slot of the next record and records taken but not yet acknowledged
    output ring_idx_t                           take_slot,
    output logic      [$clog2(CPL_SLOTS+1)-1:0] records_held,

    // a job of the block is not yet taken
    input logic jobs_ahead,

    ptd_dma_wr_if.client cpl_wr
);

  localparam int unsigned CPL_ALIGN_W = $clog2(CPL_BYTES);
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned CPL_W = CPL_BYTES * 8;
  localparam int unsigned PTR_W = $clog2(CPL_SLOTS);
  localparam int unsigned FILL_W = $clog2(CPL_SLOTS + 1);
  localparam int unsigned BURST_W = $clog2(CPL_BURST + 1);
  localparam int unsigned XFER_W = (CPL_TRANSFERS > 1) ? $clog2(CPL_TRANSFERS) : 1;
  localparam int unsigned XFILL_W = $clog2(CPL_TRANSFERS + 1);

  // Record bit positions
  localparam int unsigned REC_STATUS = CPL_STATUS * 8;
  localparam int unsigned REC_DETAIL = CPL_STATUS * 8 + 8;
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_HARQ = CPL_STATUS * 8 + 20;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;
  localparam int unsigned REC_HALF = CPL_STATS * 8;
  localparam int unsigned REC_CRC_CHECKED = CPL_STATS * 8 + 8;
  localparam int unsigned REC_CRC_PASS = CPL_STATS * 8 + 9;
  localparam int unsigned REC_STOP = CPL_STATS * 8 + 12;
  localparam int unsigned REC_FLIPS = CPL_STATS * 8 + 16;
  localparam int unsigned REC_PHASE = CPL_PHASE * 8 + 31;

  // ===========================================================================
  // Ring-size mask
  // ===========================================================================
  // Registered to keep CPL_SIZE off the ring-full path to done_ready. It is
  // loaded in every cycle, reset included, and lags CPL_SIZE by one cycle.
  // CPL_SIZE is written only while no ring is enabled and the queue is idle,
  // and no ring can be enabled in the cycle after that write or a reset.
  ring_idx_t size_mask;

  always_ff @(posedge clk) begin
    size_mask <= ~(RING_IDX_W'('1) << cpl_size);
  end

  // ===========================================================================
  // Record buffer
  // ===========================================================================
  // Entries run from head (oldest unacknowledged) over issue (next to write)
  // to tail (next to take). Each pointer has its ring slot beside it.
  logic      [    PTR_W-1:0] head;
  logic      [    PTR_W-1:0] issue_ptr;
  logic      [    PTR_W-1:0] tail;
  logic      [   FILL_W-1:0] fill;
  logic      [   FILL_W-1:0] waiting;
  ring_idx_t                 issue_slot;
  ring_idx_t                 tail_slot;
  logic                      tail_phase;
  logic      [CPL_SLOTS-1:0] entry_error;

  // ===========================================================================
  // Source choice
  // ===========================================================================
  logic                      ring_full;
  logic                      can_take;
  logic      [ SOURCE_W-1:0] last_source;
  logic      [ SOURCE_W-1:0] pick;
  logic                      pick_valid;
  logic                      take;

  assign ring_full = ((tail_slot + 1'b1) & size_mask) == cpl_cons;
  assign can_take  = fill != FILL_W'(CPL_SLOTS) && !ring_full;

  // round robin, starting after the last source served
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int offset = SOURCES; offset >= 1; offset--) begin
      automatic int source = int'(last_source) + offset;
      if (source >= SOURCES) source -= SOURCES;
      if (done_valid[source]) begin
        pick       = SOURCE_W'(source);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    done_ready = '0;
    if (can_take && pick_valid) done_ready[pick] = 1'b1;
  end

  assign take = |done_ready;

  // ===========================================================================
  // Record build
  // ===========================================================================
  // The record takes only the identity and outcome fields of the token
  /* verilator lint_off UNUSEDSIGNAL */
  job_t             taken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CPL_W-1:0] record;

  always_comb begin
    taken                         = done_job[pick];
    record                        = '0;
    record[CPL_TAG*8+:32]         = taken.tag;
    record[REC_STATUS+:8]         = taken.status;
    record[REC_DETAIL+:8]         = taken.err_field;
    record[REC_RING]              = taken.ring;
    record[REC_INDEX+:RING_IDX_W] = taken.ring_index;
    record[REC_PHASE]             = tail_phase;
    if (taken.ring == RING_DEC) begin
      record[REC_HARQ+:2] = taken.harq_state;
      if (taken.status == ST_OK) begin
        record[REC_HALF+:HALF_W]   = taken.stats.half_used;
        record[REC_CRC_CHECKED]    = taken.stats.crc_checked;
        record[REC_CRC_PASS]       = taken.stats.crc_pass;
        record[REC_STOP+:2]        = taken.stats.stop_reason;
        record[REC_FLIPS+:FLIPS_W] = taken.stats.flips;
      end
    end
  end

  logic             buffer_read;
  logic [PTR_W-1:0] buffer_addr;
  logic [CPL_W-1:0] buffer_data;

  ptd_ram_1r1w #(
      .WIDTH(CPL_W),
      .DEPTH(CPL_SLOTS)
  ) u_records (
      .clk  (clk),
      .we   (take),
      .waddr(tail),
      .wdata(record),
      .re   (buffer_read),
      .raddr(buffer_addr),
      .rdata(buffer_data)
  );

  always_ff @(posedge clk) begin
    if (take) entry_error[tail] <= taken.status != ST_OK;
  end

  // ===========================================================================
  // Write decision
  // ===========================================================================
  // A write starts at once when nothing is in flight. While one is in flight
  // and jobs are still ahead, the next waits for a full burst, so the records
  // taken during a round trip share one write and a stream holds one write
  // burst of the DMA. A write cut short at the ring end or a 4 KiB boundary
  // waits as well. With no job ahead the waiting records go at once, so the
  // end of a stream is not held for a round trip.
  //
  // A write never crosses a 4 KiB boundary, so the DMA never splits it and
  // each write is one burst with its own response.
  localparam int unsigned PAGE_RECORDS = 4096 / CPL_BYTES;
  localparam int unsigned PAGE_REC_W = $clog2(PAGE_RECORDS);

  logic      [   BURST_W-1:0] burst;
  ring_idx_t                  to_end;
  logic      [PAGE_REC_W-1:0] page_record;
  logic      [  PAGE_REC_W:0] to_page;
  logic      [   XFILL_W-1:0] in_flight;
  logic                       hold;
  logic                       req_pending;
  logic      [   BURST_W-1:0] data_left;
  logic                       start;

  always_comb begin
    to_end      = (~issue_slot & size_mask) + 1'b1;
    page_record = cpl_base[CPL_ALIGN_W+:PAGE_REC_W] + issue_slot[PAGE_REC_W-1:0];
    to_page     = (PAGE_REC_W + 1)'(PAGE_RECORDS) - (PAGE_REC_W + 1)'(page_record);
    burst       = BURST_W'(CPL_BURST);
    if (waiting < FILL_W'(burst)) burst = BURST_W'(waiting);
    if (to_end < RING_IDX_W'(burst)) burst = BURST_W'(to_end);
    if (to_page < (PAGE_REC_W + 1)'(burst)) burst = BURST_W'(to_page);
  end

  // A failed response stops new writes in its own cycle, because hold is
  // only set in the next one
  logic fail_taken;

  assign fail_taken = cpl_wr.rsp_valid && cpl_wr.rsp_ready && cpl_wr.rsp_err;

  assign start = !hold && !fail_taken && waiting != '0 &&
      in_flight != XFILL_W'(CPL_TRANSFERS) && !req_pending && data_left == '0 &&
      (in_flight == '0 || !jobs_ahead || burst == BURST_W'(CPL_BURST));

  // ===========================================================================
  // Transfers in flight
  // ===========================================================================
  logic      [CPL_TRANSFERS-1:0][BURST_W-1:0] xfer_count;
  ring_idx_t [CPL_TRANSFERS-1:0]              xfer_slot;
  logic      [       XFER_W-1:0]              xfer_head;
  logic      [       XFER_W-1:0]              xfer_tail;
  logic                                       rsp_take;
  logic                                       rsp_ok;
  logic      [       FILL_W-1:0]              retire_left;
  logic      [       FILL_W-1:0]              retire_sum;
  logic                                       retry;

  assign rsp_take    = cpl_wr.rsp_valid && cpl_wr.rsp_ready;
  assign rsp_ok      = rsp_take && !cpl_wr.rsp_err && !hold;
  assign retire_sum  = retire_left + (rsp_ok ? FILL_W'(xfer_count[xfer_head]) : '0);
  assign record_done = retire_sum != '0;

  // The rewrite waits until every response of the failed round is back
  assign retry       = hold && !cpl_err_valid && in_flight == '0 && retire_left == '0;

  always_ff @(posedge clk) begin
    if (start) begin
      xfer_count[xfer_tail] <= burst;
      xfer_slot[xfer_tail]  <= issue_slot;
    end
  end

  // ===========================================================================
  // Pointers and error state
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head          <= '0;
      issue_ptr     <= '0;
      tail          <= '0;
      fill          <= '0;
      waiting       <= '0;
      issue_slot    <= '0;
      tail_slot     <= '0;
      tail_phase    <= 1'b1;
      cpl_prod      <= '0;
      last_source   <= '0;
      xfer_head     <= '0;
      xfer_tail     <= '0;
      in_flight     <= '0;
      retire_left   <= '0;
      hold          <= 1'b0;
      cpl_err_valid <= 1'b0;
      cpl_err_resp  <= RESP_OKAY;
      cpl_err_index <= '0;
    end else begin
      automatic logic [FILL_W-1:0] waiting_next = waiting + FILL_W'(take);

      // take
      if (take) begin
        last_source <= pick;
        tail        <= tail + 1'b1;
        tail_slot   <= (tail_slot + 1'b1) & size_mask;
        if (((tail_slot + 1'b1) & size_mask) == '0) tail_phase <= !tail_phase;
      end

      // write
      if (start) begin
        issue_ptr  <= issue_ptr + PTR_W'(burst);
        issue_slot <= (issue_slot + RING_IDX_W'(burst)) & size_mask;
        waiting_next = waiting_next - FILL_W'(burst);
        xfer_tail <= (xfer_tail == XFER_W'(CPL_TRANSFERS - 1)) ? '0 : xfer_tail + 1'b1;
      end
      if (rsp_take) begin
        xfer_head <= (xfer_head == XFER_W'(CPL_TRANSFERS - 1)) ? '0 : xfer_head + 1'b1;
      end
      in_flight <= in_flight + XFILL_W'(start) - XFILL_W'(rsp_take);

      // responses, the first failure of a round is kept
      if (fail_taken && !hold) begin
        hold          <= 1'b1;
        cpl_err_valid <= 1'b1;
        cpl_err_resp  <= cpl_wr.rsp_resp;
        cpl_err_index <= xfer_slot[xfer_head];
      end else if (cpl_err_clear) begin
        cpl_err_valid <= 1'b0;
      end

      // retire one record per cycle
      retire_left <= retire_sum - FILL_W'(record_done);
      if (record_done) begin
        head     <= head + 1'b1;
        cpl_prod <= (cpl_prod + 1'b1) & size_mask;
      end
      fill <= fill + FILL_W'(take) - FILL_W'(record_done);

      // write again from the failed record
      if (retry) begin
        hold       <= 1'b0;
        issue_ptr  <= head;
        issue_slot <= cpl_prod;
        waiting_next = fill + FILL_W'(take);
      end
      waiting <= waiting_next;

      // Configuration is accepted only while idle, so nothing is in flight
      if (cpl_reset) begin
        cpl_prod   <= '0;
        issue_slot <= '0;
        tail_slot  <= '0;
        tail_phase <= 1'b1;
      end
    end
  end

  assign record_error = entry_error[head];
  assign record_index = cpl_prod;
  assign take_slot    = tail_slot;
  assign records_held = fill;

  // ===========================================================================
  // Request and data
  // ===========================================================================
  addr_t    req_addr;
  dma_len_t req_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pending <= 1'b0;
    end else if (start) begin
      req_pending <= 1'b1;
    end else if (cpl_wr.req_ready) begin
      req_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      req_addr <= cpl_base + ADDR_W'({issue_slot, CPL_ALIGN_W'(0)});
      req_len  <= DMA_LEN_W'({burst, CPL_ALIGN_W'(0)});
    end
  end

  // Beats are read one cycle ahead into a two-entry output buffer
  localparam int unsigned OUT_DEPTH = 2;

  logic [OUT_DEPTH-1:0][CPL_W-1:0] out_data;
  logic [OUT_DEPTH-1:0]            out_last;
  logic [          1:0]            out_fill;
  logic                            out_rd;
  logic                            out_wr;
  logic                            out_pop;
  logic                            read_pending;
  logic                            read_last;
  logic [    PTR_W-1:0]            data_ptr;

  assign out_pop = cpl_wr.data_valid && cpl_wr.data_ready;
  assign buffer_read = data_left != '0 &&
      (2'(out_fill) + 2'(read_pending) - 2'(out_pop)) < 2'(OUT_DEPTH);
  assign buffer_addr = data_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_left    <= '0;
      data_ptr     <= '0;
      read_pending <= 1'b0;
      read_last    <= 1'b0;
      out_fill     <= '0;
      out_rd       <= 1'b0;
      out_wr       <= 1'b0;
    end else begin
      if (start) begin
        data_left <= burst;
        data_ptr  <= issue_ptr;
      end else if (buffer_read) begin
        data_left <= data_left - 1'b1;
        data_ptr  <= data_ptr + 1'b1;
      end
      read_pending <= buffer_read;
      read_last    <= data_left == BURST_W'(1);

      if (read_pending) out_wr <= !out_wr;
      if (out_pop) out_rd <= !out_rd;
      out_fill <= out_fill + 2'(read_pending) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      out_data[out_wr] <= buffer_data;
      out_last[out_wr] <= read_last;
    end
  end

  assign cpl_wr.req_valid  = rst_n && req_pending;
  assign cpl_wr.req_addr   = req_addr;
  assign cpl_wr.req_len    = req_len;
  assign cpl_wr.data_valid = rst_n && out_fill != '0;
  assign cpl_wr.data       = out_data[out_rd];
  assign cpl_wr.data_last  = out_last[out_rd];
  assign cpl_wr.rsp_ready  = 1'b1;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (CPL_SLOTS < 2 || !is_pow2(CPL_SLOTS)) begin : g_slots_check
    $error("CPL_SLOTS must be a power of two, at least 2");
  end

  // Records of one write, one burst
  if (CPL_BURST > CPL_SLOTS || CPL_BURST > AXI_MAX_BEATS) begin : g_burst_check
    $error("CPL_BURST must not exceed CPL_SLOTS or %0d", AXI_MAX_BEATS);
  end

endmodule
