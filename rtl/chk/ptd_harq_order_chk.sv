// =============================================================================
// ptd_harq_order_chk.sv : decode reads behind the HARQ write-back
// =============================================================================

module ptd_harq_order_chk (
    input logic clk,
    input logic rst_n,

    // HARQ write-back
    input logic wb_req_valid,
    input logic wb_req_ready,
    input logic wb_rsp_valid,
    input logic wb_rsp_ready,

    // reads of decode jobs
    input logic table_req_valid,
    input logic table_req_ready,
    input logic input_req_valid,
    input logic input_req_ready,
    input logic harq_req_valid,
    input logic harq_req_ready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Write-back in flight
  // ===========================================================================
  // Every read of the job that writes back comes before its write-back, so
  // a read that starts while one is in flight belongs to a later job
  int unsigned wb_open;
  logic        wb_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_open <= 0;
    end else begin
      wb_open <= wb_open + ((wb_req_valid && wb_req_ready) ? 1 : 0) -
                 ((wb_rsp_valid && wb_rsp_ready) ? 1 : 0);
    end
  end

  assign wb_busy = wb_req_valid || wb_open != 0;

  // ===========================================================================
  // Read starts
  // ===========================================================================
  logic table_waiting;
  logic input_waiting;
  logic harq_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_waiting <= 1'b0;
      input_waiting <= 1'b0;
      harq_waiting  <= 1'b0;
    end else begin
      table_waiting <= table_req_valid && !table_req_ready;
      input_waiting <= input_req_valid && !input_req_ready;
      harq_waiting  <= harq_req_valid && !harq_req_ready;
    end
  end

  a_rsp_open :
  assert property (wb_rsp_valid && wb_rsp_ready |-> wb_open != 0)
  else $error("FAIL: HARQ write response without a write-back in flight");

  a_table_after_wb :
  assert property (table_req_valid && !table_waiting |-> !wb_busy)
  else $error("FAIL: table read requested while a HARQ write-back is in flight");

  a_input_after_wb :
  assert property (input_req_valid && !input_waiting |-> !wb_busy)
  else $error("FAIL: input read requested while a HARQ write-back is in flight");

  a_harq_after_wb :
  assert property (harq_req_valid && !harq_waiting |-> !wb_busy)
  else $error("FAIL: HARQ read requested while a HARQ write-back is in flight");

endmodule

bind ptd_top ptd_harq_order_chk u_harq_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wb_req_valid   (dma_wr[WR_HARQ].req_valid),
    .wb_req_ready   (dma_wr[WR_HARQ].req_ready),
    .wb_rsp_valid   (dma_wr[WR_HARQ].rsp_valid),
    .wb_rsp_ready   (dma_wr[WR_HARQ].rsp_ready),
    .table_req_valid(dma_rd[RD_TABLE].req_valid),
    .table_req_ready(dma_rd[RD_TABLE].req_ready),
    .input_req_valid(dma_rd[RD_INPUT].req_valid),
    .input_req_ready(dma_rd[RD_INPUT].req_ready),
    .harq_req_valid (dma_rd[RD_HARQ].req_valid),
    .harq_req_ready (dma_rd[RD_HARQ].req_ready)
);
