// =============================================================================
// ptd_jq_cpl_formal.sv : completion writer proof harness
// =============================================================================

module ptd_jq_cpl_formal
  import ptd_pkg::*;
#(
    parameter int unsigned CPL_LOG     = 1,
    parameter bit          LIVE        = 1'b0,
    parameter int unsigned CALM_BY     = 8,
    parameter int unsigned DRAIN_FIRST = 16,
    parameter int unsigned DRAIN_NEXT  = 4,
    parameter int unsigned CPL_SLOTS   = 2,
    parameter int unsigned CPL_BURST   = 2,
    parameter bit          AHEAD_HIGH  = 1'b0
) (
    input logic clk,

    // finished jobs of the decode and encode paths, and whether more are ahead
    input logic [1:0]      offer,
    input logic [1:0][7:0] offer_status,
    input logic [1:0][1:0] offer_tag,
    input logic            ahead,

    // software
    input logic cpl_config,
    input logic cpl_consume,
    input logic err_clear,

    // completion writes
    input logic cpl_req_ready,
    input logic cpl_data_ready,
    input logic cpl_rsp_valid,
    input logic cpl_rsp_err,
    input logic cpl_rsp_slverr,

    // cooperative environment from here on
    input logic quiet
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned PATHS = 2;
  localparam int unsigned CPL_RING = 1 << CPL_LOG;
  localparam int unsigned WR_TRANSFERS = 2;
  localparam int unsigned TAKEN_CAP = CPL_SLOTS + 1;
  localparam int unsigned TAKEN_W = $clog2(TAKEN_CAP + 1);
  localparam int unsigned REC_BYTES = 32;
  localparam int unsigned REC_TAG = CPL_TAG * 8;
  localparam int unsigned REC_STATUS = CPL_STATUS * 8;
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;
  localparam int unsigned REC_PHASE = CPL_PHASE * 8 + 31;
  localparam int unsigned INDEX_W = 2;
  localparam ring_idx_t CPL_MASK = ring_idx_t'(CPL_RING - 1);
  localparam addr_t CPL_BASE = addr_t'('h3_0000);

  typedef logic [CPL_LOG-1:0] slot_t;

  // ===========================================================================
  // Reset and the cooperative phase
  // ===========================================================================
  // Only the liveness task has a cooperative phase. From then on no job is
  // offered, software consumes every record and clears every error, and the
  // write port is ready and answers without error.
  logic       rst_n;
  logic       calm;
  logic [7:0] calm_cycles;

  ptd_formal_calm #(
      .LIVE   (LIVE),
      .CALM_BY(CALM_BY)
  ) u_calm (
      .clk        (clk),
      .quiet      (quiet),
      .rst_n      (rst_n),
      .calm       (calm),
      .calm_cycles(calm_cycles)
  );

  // ===========================================================================
  // Finished jobs
  // ===========================================================================
  // Each path offers its jobs in ring order, holds an offer until it is
  // taken and numbers its jobs from zero. The third source, which carries
  // encode jobs in builds without the encoder, stays idle as in the default
  // build.
  logic    [SOURCES-1:0]              done_valid;
  logic    [SOURCES-1:0]              done_ready;
  job_t    [SOURCES-1:0]              done_job;
  logic    [  PATHS-1:0]              offering;
  logic    [  PATHS-1:0][INDEX_W-1:0] next_index;
  status_e [  PATHS-1:0]              held_status;
  logic    [  PATHS-1:0][        1:0] held_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offering   <= '0;
      next_index <= '0;
    end else begin
      for (int path = 0; path < PATHS; path++) begin
        if (done_ready[path]) begin
          offering[path]   <= 1'b0;
          next_index[path] <= next_index[path] + 1'b1;
        end else if (!offering[path] && !calm && offer[path]) begin
          offering[path]    <= 1'b1;
          held_status[path] <= status_e'(offer_status[path]);
          held_tag[path]    <= offer_tag[path];
        end
      end
    end
  end

  always_comb begin
    done_valid = '0;
    done_job   = '0;
    for (int path = 0; path < PATHS; path++) begin
      done_valid[path]          = offering[path];
      done_job[path].ring       = ring_e'(path);
      done_job[path].ring_index = ring_idx_t'(next_index[path]);
      done_job[path].status     = held_status[path];
      done_job[path].tag        = 32'(held_tag[path]);
    end
    done_job[SOURCES-1].ring = RING_ENC;
  end

  // ===========================================================================
  // Register file
  // ===========================================================================
  ptd_dma_wr_if cpl_wr ();

  ring_idx_t                           cpl_prod;
  logic                                cpl_err_valid;
  logic      [                    1:0] cpl_err_resp;
  ring_idx_t                           cpl_err_index;
  logic                                record_done;
  logic                                record_error;
  ring_idx_t                           record_index;
  ring_idx_t                           take_slot;
  logic      [$clog2(CPL_SLOTS+1)-1:0] records_held;

  slot_t                               cpl_cons;
  logic                                cpl_take;
  logic                                cpl_reset;
  logic                                cpl_err_clear;
  logic                                idle;

  // The register file commits one write per cycle
  assign cpl_take = (calm || (cpl_consume && !cpl_config && !err_clear)) &&
      cpl_cons != slot_t'(cpl_prod);
  assign cpl_reset = !calm && cpl_config && !cpl_consume && !err_clear && idle;
  assign cpl_err_clear = (calm || (err_clear && !cpl_config && !cpl_consume)) && cpl_err_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || cpl_reset) cpl_cons <= '0;
    else if (cpl_take) cpl_cons <= (cpl_cons + 1'b1) & CPL_LOG'(CPL_MASK);
  end

  // Jobs ahead are free, or held high as in a long stream, where a partial
  // write waits for the write in flight
  logic jobs_ahead;

  assign jobs_ahead = AHEAD_HIGH || ahead;

  ptd_jq_complete #(
      .SOURCES      (SOURCES),
      .CPL_SLOTS    (CPL_SLOTS),
      .CPL_BURST    (CPL_BURST),
      .CPL_TRANSFERS(WR_TRANSFERS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_job     (done_job),
      .cpl_base     (CPL_BASE),
      .cpl_size     (RING_LOG2_W'(CPL_LOG)),
      .cpl_cons     (ring_idx_t'(cpl_cons)),
      .cpl_reset    (cpl_reset),
      .cpl_prod     (cpl_prod),
      .cpl_err_valid(cpl_err_valid),
      .cpl_err_resp (cpl_err_resp),
      .cpl_err_index(cpl_err_index),
      .cpl_err_clear(cpl_err_clear),
      .record_done  (record_done),
      .record_error (record_error),
      .record_index (record_index),
      .take_slot    (take_slot),
      .records_held (records_held),
      .jobs_ahead   (jobs_ahead),
      .cpl_wr       (cpl_wr.client)
  );

  // ===========================================================================
  // Completion writes
  // ===========================================================================
  // Requests, data and responses each keep request order, and a write takes
  // data only once its request is accepted, as the DMA write client does.
  // A slot counts as written when the response of its write returns OKAY.
  logic  [WR_TRANSFERS-1:0] wr_open;
  logic  [WR_TRANSFERS-1:0] wr_filled;
  slot_t [WR_TRANSFERS-1:0] wr_slot;
  slot_t [WR_TRANSFERS-1:0] wr_beats;
  logic                     wr_head;
  logic                     wr_fill;
  logic                     wr_tail;
  slot_t                    wr_beat;
  logic                     wr_push;
  logic                     wr_data;
  logic                     wr_done;
  logic                     wr_ok;
  slot_t                    record_slot;

  assign cpl_wr.req_ready = !wr_open[wr_tail] && (calm || cpl_req_ready);
  assign cpl_wr.data_ready = wr_open[wr_fill] && !wr_filled[wr_fill] && (calm || cpl_data_ready);
  assign cpl_wr.rsp_valid = wr_open[wr_head] && wr_filled[wr_head] && (calm || cpl_rsp_valid);
  assign cpl_wr.rsp_err = !calm && cpl_rsp_err;
  assign cpl_wr.rsp_resp = cpl_wr.rsp_err ? (cpl_rsp_slverr ? RESP_SLVERR : RESP_DECERR)
                                            : RESP_OKAY;
  assign wr_push = cpl_wr.req_valid && cpl_wr.req_ready;
  assign wr_data = cpl_wr.data_valid && cpl_wr.data_ready;
  assign wr_done = cpl_wr.rsp_valid && cpl_wr.rsp_ready;
  assign wr_ok = wr_done && !cpl_wr.rsp_err;
  assign record_slot = (wr_slot[wr_fill] + wr_beat) & CPL_LOG'(CPL_MASK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_open   <= '0;
      wr_filled <= '0;
      wr_head   <= 1'b0;
      wr_fill   <= 1'b0;
      wr_tail   <= 1'b0;
      wr_beat   <= '0;
    end else begin
      if (wr_push) begin
        wr_open[wr_tail]  <= 1'b1;
        wr_slot[wr_tail]  <= CPL_LOG'((cpl_wr.req_addr - CPL_BASE) / REC_BYTES);
        wr_beats[wr_tail] <= CPL_LOG'(cpl_wr.req_len / REC_BYTES);
        wr_tail           <= !wr_tail;
      end
      if (wr_data) begin
        if (cpl_wr.data_last) begin
          wr_filled[wr_fill] <= 1'b1;
          wr_fill            <= !wr_fill;
          wr_beat            <= '0;
        end else begin
          wr_beat <= wr_beat + 1'b1;
        end
      end
      if (wr_done) begin
        wr_open[wr_head]   <= 1'b0;
        wr_filled[wr_head] <= 1'b0;
        wr_head            <= !wr_head;
      end
    end
  end

  // ===========================================================================
  // Completion ring memory
  // ===========================================================================
  typedef struct packed {
    logic               ring;
    logic [INDEX_W-1:0] index;
    logic [1:0]         tag;
    status_e            status;
  } record_t;

  logic    [CPL_RING-1:0] slot_written;
  record_t [CPL_RING-1:0] slot_record;
  logic    [CPL_RING-1:0] slot_phase;
  slot_t                  cpl_last;
  slot_t                  cpl_step;
  logic                   cpl_reset_seen;
  logic                   retire;
  logic                   phase;

  always_ff @(posedge clk) begin
    if (wr_data) begin
      slot_record[record_slot] <= '{
          ring: cpl_wr.data[REC_RING],
          index: cpl_wr.data[REC_INDEX+:INDEX_W],
          tag: cpl_wr.data[REC_TAG+:2],
          status: status_e'(cpl_wr.data[REC_STATUS+:8])
      };
      slot_phase[record_slot] <= cpl_wr.data[REC_PHASE];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_written <= '0;
    end else begin
      for (int slot = 0; slot < CPL_RING; slot++) begin
        automatic slot_t offset = (slot_t'(slot) - wr_slot[wr_head]) & CPL_LOG'(CPL_MASK);
        if (wr_ok && offset < wr_beats[wr_head]) begin
          slot_written[slot] <= 1'b1;
        end else if (retire && cpl_last == slot_t'(slot)) begin
          slot_written[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Taken and retired jobs
  // ===========================================================================
  // Jobs are kept in the order they were taken, which is the order of their
  // slots. CPL_PROD must pass them in that order.
  record_t [TAKEN_CAP-1:0] taken;
  logic    [  TAKEN_W-1:0] taken_count;
  record_t                 offered;
  logic                    take;
  logic                    release_job;
  logic    [  TAKEN_W-1:0] kept;

  always_comb begin
    take    = |done_ready;
    offered = '{ring: 1'b0, index: '0, tag: '0, status: ST_OK};
    for (int path = 0; path < PATHS; path++) begin
      if (done_ready[path]) begin
        offered = '{
            ring: path[0],
            index: next_index[path],
            tag: held_tag[path],
            status: held_status[path]
        };
      end
    end
    cpl_step    = (slot_t'(cpl_prod) - cpl_last) & CPL_LOG'(CPL_MASK);
    retire      = !cpl_reset_seen && cpl_step != '0;
    release_job = retire && taken_count != '0;
    kept        = taken_count - TAKEN_W'(release_job);
    idle        = taken_count == '0 && !(|offering) && wr_open == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count    <= '0;
      cpl_last       <= '0;
      cpl_reset_seen <= 1'b0;
      phase          <= 1'b1;
    end else begin
      cpl_last       <= slot_t'(cpl_prod);
      cpl_reset_seen <= cpl_reset;
      if (release_job) begin
        for (int entry = 0; entry < TAKEN_CAP - 1; entry++) taken[entry] <= taken[entry+1];
      end
      if (take && kept < TAKEN_W'(TAKEN_CAP)) taken[kept] <= offered;
      taken_count <= kept + TAKEN_W'(take && kept < TAKEN_W'(TAKEN_CAP));

      if (cpl_reset) phase <= 1'b1;
      else if (retire && ((cpl_last + 1'b1) & CPL_LOG'(CPL_MASK)) == '0) phase <= !phase;
    end
  end

  // ===========================================================================
  // Drain bound
  // ===========================================================================
  logic [7:0] pending;
  logic [7:0] drain_limit;

  assign pending = 8'(taken_count) + 8'(offering[0]) + 8'(offering[1]);

  always_ff @(posedge clk) begin
    if (calm && calm_cycles == '0) begin
      drain_limit <= pending == '0 ? 8'd1 : 8'(DRAIN_FIRST + DRAIN_NEXT * (32'(pending) - 1));
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic record_room;

  assign record_room = ((record_slot - cpl_cons) & CPL_LOG'(CPL_MASK)) >=
      ((slot_t'(cpl_prod) - cpl_cons) & CPL_LOG'(CPL_MASK));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_cpl_step : assert (cpl_reset_seen || cpl_step == '0 || cpl_step == slot_t'(1));
      a_cpl_range : assert ((cpl_prod & ~CPL_MASK) == '0);
      a_taken_bound : assert (taken_count <= TAKEN_W'(CPL_SLOTS));
      if (wr_data) begin
        a_record_room : assert (record_room);
      end
      if (retire) begin
        a_record_written : assert (slot_written[cpl_last]);
        a_record_consumed : assert (taken_count != '0);
        a_record_order : assert (slot_record[cpl_last] == taken[0]);
        a_record_phase : assert (slot_phase[cpl_last] == phase);
      end
      if (LIVE && calm_cycles != '0 && calm_cycles == drain_limit) begin
        a_drained : assert (taken_count == '0 && offering == '0);
      end
    end
  end

endmodule
