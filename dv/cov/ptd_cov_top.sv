// =============================================================================
// ptd_cov_top.sv : cover points seen at the top level
// =============================================================================

module ptd_cov_top #(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // AXI4 responses
    input logic       rvalid,
    input logic       rready,
    input logic [3:0] rid,
    input logic [1:0] rresp,
    input logic       bvalid,
    input logic       bready,
    input logic [3:0] bid,
    input logic [1:0] bresp,

    // completion records on their way to memory
    input logic         record_valid,
    input logic         record_ready,
    input logic [255:0] record,

    // registers
    input logic [ 3:0] irq_status,
    input logic [ 3:0] cpl_size,
    input logic [15:0] cpl_prod,
    input logic [15:0] cpl_cons,

    // finished jobs waiting for their records
    input logic dec_done_valid,
    input logic enc_done_valid,

    // finished decode jobs
    input logic        done_valid,
    input logic        done_ready,
    input logic [ 7:0] done_status,
    input logic [12:0] done_k,
    input logic [ 3:0] done_windows,
    input logic [ 1:0] done_memory,
    input logic [ 5:0] done_period,
    input logic [31:0] done_mask,
    input logic [15:0] done_e,
    input logic [ 1:0] done_harq
);

  // Status codes, field codes and transfer codes of the specification
  localparam int unsigned STATUSES = 6;
  localparam int unsigned ST_OK = 0;
  localparam int unsigned ST_BAD_FIELD = 1;
  localparam int unsigned ST_UNSUPPORTED = 2;
  localparam int unsigned ST_DMA_ERR = 4;
  localparam int unsigned ST_FETCH_ERR = 5;

  localparam int unsigned BAD_FIELDS = 17;
  localparam int unsigned BAD_FIELD_CODE[BAD_FIELDS] = '{
      1, 2, 3, 4, 5, 6, 8, 9, 10, 11, 12, 14, 15, 16, 17, 18, 19
  };
  localparam int unsigned UNSUPPORTED_FIELDS = 4;
  localparam int unsigned UNSUPPORTED_CODE[UNSUPPORTED_FIELDS] = '{1, 7, 12, 13};
  localparam int unsigned JOB_XFERS = 8;
  localparam int unsigned JOB_XFER_CODE[JOB_XFERS] = '{1, 2, 3, 4, 8, 9, 10, 11};

  localparam int unsigned CLIENTS = 5;
  localparam int unsigned IRQ_CAUSES = 4;
  localparam int unsigned STOP_REASONS = 3;
  localparam int unsigned WINDOW_CHOICES = 4;
  localparam int unsigned WINDOW_COUNT[WINDOW_CHOICES] = '{1, 2, 4, 8};

  // ===========================================================================
  // Record fields
  // ===========================================================================
  logic       record_fire;
  logic [7:0] status;
  logic [7:0] detail;
  logic       ring;
  logic [1:0] stop_reason;

  assign record_fire = rst_n && record_valid && record_ready;
  assign status      = record[32+:8];
  assign detail      = record[40+:8];
  assign ring        = record[48];
  assign stop_reason = record[108+:2];

  for (genvar s = 0; s < STATUSES; s++) begin : g_status
    c_status: cover property (@(posedge clk) record_fire && status == 8'(s));
  end

  for (genvar f = 0; f < BAD_FIELDS; f++) begin : g_bad_field
    c_bad_field: cover property (@(posedge clk)
        record_fire && status == 8'(ST_BAD_FIELD) && detail == 8'(BAD_FIELD_CODE[f]));
  end

  for (genvar f = 0; f < UNSUPPORTED_FIELDS; f++) begin : g_unsupported
    c_unsupported: cover property (@(posedge clk)
        record_fire && status == 8'(ST_UNSUPPORTED) && detail == 8'(UNSUPPORTED_CODE[f]));
  end

  for (genvar x = 0; x < JOB_XFERS; x++) begin : g_dma_err
    c_dma_err: cover property (@(posedge clk)
        record_fire && status == 8'(ST_DMA_ERR) && detail[3:0] == 4'(JOB_XFER_CODE[x]));
  end

  c_fetch_err: cover property (@(posedge clk)
      record_fire && status == 8'(ST_FETCH_ERR) && detail[3:0] == 4'd0);

  for (genvar r = 0; r < STOP_REASONS; r++) begin : g_stop
    c_stop: cover property (@(posedge clk)
        record_fire && status == 8'(ST_OK) && !ring && stop_reason == 2'(r));
  end

  // A decode job completes in the build without the four options
  c_minimal_build: cover property (@(posedge clk)
      !ENCODER_EN && !HARQ_EN && !TABLE_EN && !SOFT_OUT_EN &&
      record_fire && status == 8'(ST_OK) && !ring);

  // ===========================================================================
  // Error response on each DMA client
  // ===========================================================================
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    c_read_err: cover property (@(posedge clk)
        rst_n && rvalid && rready && rid == 4'(c) && rresp[1]);
    c_write_err: cover property (@(posedge clk)
        rst_n && bvalid && bready && bid == 4'(c) && bresp[1]);
  end

  // ===========================================================================
  // Interrupt causes and the completion ring
  // ===========================================================================
  for (genvar i = 0; i < IRQ_CAUSES; i++) begin : g_irq
    c_irq_cause: cover property (@(posedge clk) rst_n && irq_status[i]);
  end

  logic [15:0] size_mask;
  logic        cpl_full;

  assign size_mask = ~(16'hFFFF << cpl_size);
  assign cpl_full  = ((cpl_prod + 16'd1) & size_mask) == cpl_cons;

  c_cpl_full_stall: cover property (@(posedge clk)
      rst_n && cpl_full && (dec_done_valid || enc_done_valid));

  // ===========================================================================
  // Decode jobs that completed
  // ===========================================================================
  logic done_ok;

  assign done_ok = rst_n && done_valid && done_ready && done_status == 8'(ST_OK);

  for (genvar w = 0; w < WINDOW_CHOICES; w++) begin : g_windows
    c_windows: cover property (@(posedge clk)
        done_ok && done_windows == 4'(WINDOW_COUNT[w]));
  end

  c_memory_2: cover property (@(posedge clk) done_ok && done_memory == 2'd2);
  c_memory_3: cover property (@(posedge clk) done_ok && done_memory == 2'd3);
  c_k_40: cover property (@(posedge clk) done_ok && done_k == 13'd40);
  c_k_6144: cover property (@(posedge clk) done_ok && done_k == 13'd6144);
  c_period_1: cover property (@(posedge clk) done_ok && done_period == 6'd1);
  c_period_32: cover property (@(posedge clk) done_ok && done_period == 6'd32);
  c_harq_off: cover property (@(posedge clk) done_ok && done_harq == 2'd0);
  c_harq_store: cover property (@(posedge clk) done_ok && done_harq == 2'd1);
  c_harq_combine: cover property (@(posedge clk) done_ok && done_harq == 2'd2);

  // Transmitted positions T of the circular buffer. With E > 2T the
  // transmission wraps from Ncb - 1 to 0 at least twice, wherever it starts.
  int unsigned parity;
  int unsigned period;
  int unsigned period_bits;
  int unsigned tail_bits;
  int unsigned sent;

  always_comb begin
    parity      = 2 * int'(done_k) + 2 * int'(done_memory);
    period      = (done_period == '0) ? 1 : int'(done_period);
    period_bits = 0;
    tail_bits   = 0;
    for (int b = 0; b < 32; b++) begin
      if (b < period && done_mask[b]) period_bits++;
      if (b < int'(parity % period) && done_mask[b]) tail_bits++;
    end
    sent = int'(done_k) + 2 * int'(done_memory) + (parity / period) * period_bits + tail_bits;
  end

  c_repetition_2_wraps: cover property (@(posedge clk) done_ok && int'(done_e) > 2 * sent);

endmodule
