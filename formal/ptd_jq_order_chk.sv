// =============================================================================
// ptd_jq_order_chk.sv : fetched descriptors complete once, in ring order
// =============================================================================

module ptd_jq_order_chk
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH       = 16,
    parameter int unsigned STALL_LIMIT = 200_000
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]                  ring_reset,
    input logic [1:0][RING_LOG2_W-1:0] ring_size,

    input logic      fetch_valid,
    input logic      fetch_ready,
    input ring_e     fetch_ring,
    input ring_idx_t fetch_index,

    input logic  cpl_data_valid,
    input logic  cpl_data_ready,
    input beat_t cpl_data,
    input logic  cpl_rsp_valid,
    input logic  cpl_rsp_ready,
    input logic  cpl_rsp_err
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Fetched and not yet recorded, per ring
  // ===========================================================================
  ring_idx_t               order     [RINGS] [DEPTH];
  logic        [PTR_W-1:0] head      [RINGS];
  logic        [PTR_W-1:0] tail      [RINGS];
  logic        [  PTR_W:0] count     [RINGS];
  ring_idx_t               expected  [RINGS];
  int unsigned             waiting   [RINGS];
  logic                    fetch     [RINGS];
  logic                    record    [RINGS];
  logic                    rec_ring;
  ring_idx_t               rec_index;
  int unsigned             recorded;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      fetch[ring]  = fetch_valid && fetch_ready && fetch_ring == ring_e'(ring);
      record[ring] = cpl_rsp_valid && cpl_rsp_ready && !cpl_rsp_err && rec_ring == ring[0];
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_data_valid && cpl_data_ready) begin
      rec_ring  <= cpl_data[REC_RING];
      rec_index <= cpl_data[REC_INDEX+:RING_IDX_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recorded <= 0;
      for (int ring = 0; ring < RINGS; ring++) begin
        head[ring]     <= '0;
        tail[ring]     <= '0;
        count[ring]    <= '0;
        expected[ring] <= '0;
        waiting[ring]  <= 0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (fetch[ring]) begin
          order[ring][tail[ring]] <= fetch_index;
          tail[ring]              <= tail[ring] + 1'b1;
        end
        if (record[ring]) begin
          head[ring] <= head[ring] + 1'b1;
          recorded   <= recorded + 1;
        end
        count[ring] <= count[ring] + (PTR_W + 1)'(fetch[ring]) - (PTR_W + 1)'(record[ring]);

        if (ring_reset[ring]) begin
          expected[ring] <= '0;
        end else if (fetch[ring]) begin
          expected[ring] <= (fetch_index + 1'b1) & ~(RING_IDX_W'('1) << ring_size[ring]);
        end

        if (count[ring] == '0 || record[ring]) waiting[ring] <= 0;
        else waiting[ring] <= waiting[ring] + 1;
      end
    end
  end

  // ===========================================================================
  // Order, duplicates and loss
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    a_fetch_order :
    assert property (fetch[ring] |-> fetch_index == expected[ring])
    else
      $error("FAIL: ring %0d fetched index %0d, expected %0d", ring, fetch_index, expected[ring]);

    a_record_fetched :
    assert property (record[ring] |-> count[ring] != '0)
    else $error("FAIL: ring %0d record %0d without a fetched job", ring, rec_index);

    a_record_order :
    assert property (record[ring] |-> rec_index == order[ring][head[ring]])
    else
      $error("FAIL: ring %0d record %0d, expected %0d", ring, rec_index, order[ring][head[ring]]);

    a_tracker_room :
    assert property (fetch[ring] |-> count[ring] != (PTR_W + 1)'(DEPTH))
    else $error("FAIL: more than %0d ring %0d jobs in flight", DEPTH, ring);

    a_no_loss :
    assert property (waiting[ring] < STALL_LIMIT)
    else
      $error(
          "FAIL: ring %0d job %0d not recorded in %0d cycles",
          ring,
          order[ring][head[ring]],
          STALL_LIMIT
      );
  end

  final $display("ptd_jq_order_chk: %0d records checked", recorded);

endmodule

bind ptd_job_queue ptd_jq_order_chk u_order_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ring_reset    (regs.ring_reset),
    .ring_size     (regs.ring_size),
    .fetch_valid   (desc_rd.req_valid),
    .fetch_ready   (desc_rd.req_ready),
    .fetch_ring    (desc_ring),
    .fetch_index   (desc_index),
    .cpl_data_valid(cpl_wr.data_valid),
    .cpl_data_ready(cpl_wr.data_ready),
    .cpl_data      (cpl_wr.data),
    .cpl_rsp_valid (cpl_wr.rsp_valid),
    .cpl_rsp_ready (cpl_wr.rsp_ready),
    .cpl_rsp_err   (cpl_wr.rsp_err)
);
