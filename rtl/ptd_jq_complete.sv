// =============================================================================
// ptd_jq_complete.sv : completion record writer
// =============================================================================

module ptd_jq_complete
  import ptd_pkg::*;
#(
    parameter int unsigned SOURCES = 3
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

    ptd_dma_wr_if.client cpl_wr
);

  localparam int unsigned CPL_ALIGN_W = $clog2(CPL_BYTES);
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned CPL_W = CPL_BYTES * 8;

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

  typedef enum logic [1:0] {
    CPL_IDLE,
    CPL_SEND,
    CPL_WAIT,
    CPL_HOLD
  } cpl_state_e;

  cpl_state_e                state;

  // ===========================================================================
  // Source choice
  // ===========================================================================
  ring_idx_t                 size_mask;
  logic                      ring_full;
  logic       [SOURCE_W-1:0] last_source;
  logic       [SOURCE_W-1:0] pick;
  logic                      pick_valid;

  assign size_mask = ~(RING_IDX_W'('1) << cpl_size);
  assign ring_full = ((cpl_prod + 1'b1) & size_mask) == cpl_cons;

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
    if (state == CPL_IDLE && !ring_full && pick_valid) done_ready[pick] = 1'b1;
  end

  // ===========================================================================
  // Record build
  // ===========================================================================
  // The record takes only the identity and outcome fields of the token
  /* verilator lint_off UNUSEDSIGNAL */
  job_t             taken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CPL_W-1:0] record;
  logic             phase;

  always_comb begin
    taken                         = done_job[pick];
    record                        = '0;
    record[CPL_TAG*8+:32]         = taken.tag;
    record[REC_STATUS+:8]         = taken.status;
    record[REC_DETAIL+:8]         = taken.err_field;
    record[REC_RING]              = taken.ring;
    record[REC_INDEX+:RING_IDX_W] = taken.ring_index;
    record[REC_PHASE]             = phase;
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

  // ===========================================================================
  // Write sequence
  // ===========================================================================
  logic              req_pending;
  logic              data_pending;
  logic  [CPL_W-1:0] data;
  addr_t             req_addr;
  logic              is_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= CPL_IDLE;
      last_source   <= '0;
      req_pending   <= 1'b0;
      data_pending  <= 1'b0;
      cpl_prod      <= '0;
      phase         <= 1'b1;
      cpl_err_valid <= 1'b0;
      cpl_err_resp  <= RESP_OKAY;
      cpl_err_index <= '0;
    end else begin
      unique case (state)
        CPL_IDLE: begin
          if (|done_ready) begin
            state        <= CPL_SEND;
            last_source  <= pick;
            req_pending  <= 1'b1;
            data_pending <= 1'b1;
          end
        end
        CPL_SEND: begin
          if (cpl_wr.req_ready) req_pending <= 1'b0;
          if (cpl_wr.data_ready) data_pending <= 1'b0;
          if ((!req_pending || cpl_wr.req_ready) && (!data_pending || cpl_wr.data_ready)) begin
            state <= CPL_WAIT;
          end
        end
        CPL_WAIT: begin
          if (cpl_wr.rsp_valid) begin
            if (cpl_wr.rsp_err) begin
              state         <= CPL_HOLD;
              cpl_err_valid <= 1'b1;
              cpl_err_resp  <= cpl_wr.rsp_resp;
              cpl_err_index <= cpl_prod;
            end else begin
              state    <= CPL_IDLE;
              cpl_prod <= (cpl_prod + 1'b1) & size_mask;
              if (((cpl_prod + 1'b1) & size_mask) == '0) phase <= !phase;
            end
          end
        end
        CPL_HOLD: begin
          // same record, same slot, once software clears the error
          if (cpl_err_clear) begin
            state         <= CPL_SEND;
            cpl_err_valid <= 1'b0;
            req_pending   <= 1'b1;
            data_pending  <= 1'b1;
          end
        end
        default: state <= CPL_IDLE;
      endcase

      if (cpl_reset) begin
        cpl_prod <= '0;
        phase    <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|done_ready) begin
      data     <= record;
      req_addr <= cpl_base + ADDR_W'({cpl_prod, CPL_ALIGN_W'(0)});
      is_error <= taken.status != ST_OK;
    end
  end

  assign cpl_wr.req_valid  = rst_n && state == CPL_SEND && req_pending;
  assign cpl_wr.req_addr   = req_addr;
  assign cpl_wr.req_len    = DMA_LEN_W'(CPL_BYTES);
  assign cpl_wr.data_valid = rst_n && state == CPL_SEND && data_pending;
  assign cpl_wr.data       = data;
  assign cpl_wr.data_last  = 1'b1;
  assign cpl_wr.rsp_ready  = state == CPL_WAIT;

  assign record_done       = state == CPL_WAIT && cpl_wr.rsp_valid && !cpl_wr.rsp_err;
  assign record_error      = is_error;
  assign record_index      = cpl_prod;

endmodule
