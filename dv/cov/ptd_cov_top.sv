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

    // Only the error bit of a response and some record fields have points
    /* verilator lint_off UNUSEDSIGNAL */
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
    /* verilator lint_on UNUSEDSIGNAL */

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

  // ===========================================================================
  // Record fields
  // ===========================================================================
  // A field that does not apply reads as a code that no point looks for
  localparam logic [7:0] NO_FIELD = 8'hFF;
  localparam logic [3:0] NO_XFER = 4'hF;

  logic       record_fire;
  logic [7:0] status;
  logic [7:0] detail;
  logic       ring;
  logic [1:0] stop_reason;
  logic [7:0] bad_field;
  logic [7:0] unsupported;
  logic [3:0] dma_err;
  logic [3:0] fetch_err;
  logic       decode_ok;

  assign record_fire = rst_n && record_valid && record_ready;
  assign status      = record[32+:8];
  assign detail      = record[40+:8];
  assign ring        = record[48];
  assign stop_reason = record[108+:2];
  assign bad_field   = (record_fire && status == 8'd1) ? detail : NO_FIELD;
  assign unsupported = (record_fire && status == 8'd2) ? detail : NO_FIELD;
  assign dma_err     = (record_fire && status == 8'd4) ? detail[3:0] : NO_XFER;
  assign fetch_err   = (record_fire && status == 8'd5) ? detail[3:0] : NO_XFER;
  assign decode_ok   = record_fire && status == 8'd0 && !ring;

  // Status of each record
  c_status_ok :
  cover property (@(posedge clk) record_fire && status == 8'd0);
  c_status_bad_field :
  cover property (@(posedge clk) record_fire && status == 8'd1);
  c_status_unsupported :
  cover property (@(posedge clk) record_fire && status == 8'd2);
  c_status_bad_table :
  cover property (@(posedge clk) record_fire && status == 8'd3);
  c_status_dma_err :
  cover property (@(posedge clk) record_fire && status == 8'd4);
  c_status_fetch_err :
  cover property (@(posedge clk) record_fire && status == 8'd5);

  // Failing field of BAD_FIELD
  c_bad_field_op :
  cover property (@(posedge clk) bad_field == 8'd1);
  c_bad_field_k :
  cover property (@(posedge clk) bad_field == 8'd2);
  c_bad_field_windows :
  cover property (@(posedge clk) bad_field == 8'd3);
  c_bad_field_memory :
  cover property (@(posedge clk) bad_field == 8'd4);
  c_bad_field_poly_fb :
  cover property (@(posedge clk) bad_field == 8'd5);
  c_bad_field_poly_ff :
  cover property (@(posedge clk) bad_field == 8'd6);
  c_bad_field_qpp :
  cover property (@(posedge clk) bad_field == 8'd8);
  c_bad_field_e :
  cover property (@(posedge clk) bad_field == 8'd9);
  c_bad_field_k0 :
  cover property (@(posedge clk) bad_field == 8'd10);
  c_bad_field_mask :
  cover property (@(posedge clk) bad_field == 8'd11);
  c_bad_field_harq_mode :
  cover property (@(posedge clk) bad_field == 8'd12);
  c_bad_field_in_shift :
  cover property (@(posedge clk) bad_field == 8'd14);
  c_bad_field_half_limit :
  cover property (@(posedge clk) bad_field == 8'd15);
  c_bad_field_min_half :
  cover property (@(posedge clk) bad_field == 8'd16);
  c_bad_field_crc :
  cover property (@(posedge clk) bad_field == 8'd17);
  c_bad_field_scale :
  cover property (@(posedge clk) bad_field == 8'd18);
  c_bad_field_addr :
  cover property (@(posedge clk) bad_field == 8'd19);

  // Failing field of UNSUPPORTED
  c_unsupported_op :
  cover property (@(posedge clk) unsupported == 8'd1);
  c_unsupported_ilv_mode :
  cover property (@(posedge clk) unsupported == 8'd7);
  c_unsupported_harq_mode :
  cover property (@(posedge clk) unsupported == 8'd12);
  c_unsupported_soft_out :
  cover property (@(posedge clk) unsupported == 8'd13);

  // Failing transfer of DMA_ERR and FETCH_ERR
  c_dma_err_input :
  cover property (@(posedge clk) dma_err == 4'd1);
  c_dma_err_harq_read :
  cover property (@(posedge clk) dma_err == 4'd2);
  c_dma_err_table :
  cover property (@(posedge clk) dma_err == 4'd3);
  c_dma_err_encoder_input :
  cover property (@(posedge clk) dma_err == 4'd4);
  c_dma_err_harq_write :
  cover property (@(posedge clk) dma_err == 4'd8);
  c_dma_err_hard :
  cover property (@(posedge clk) dma_err == 4'd9);
  c_dma_err_soft :
  cover property (@(posedge clk) dma_err == 4'd10);
  c_dma_err_encoder_output :
  cover property (@(posedge clk) dma_err == 4'd11);
  c_fetch_err_descriptor :
  cover property (@(posedge clk) fetch_err == 4'd0);

  // Stop reason of decode jobs that completed
  c_stop_limit :
  cover property (@(posedge clk) decode_ok && stop_reason == 2'd0);
  c_stop_crc :
  cover property (@(posedge clk) decode_ok && stop_reason == 2'd1);
  c_stop_stability :
  cover property (@(posedge clk) decode_ok && stop_reason == 2'd2);

  // A decode job completes in the build without the four options
  c_minimal_build :
  cover property (@(posedge clk) !ENCODER_EN && !HARQ_EN && !TABLE_EN && !SOFT_OUT_EN && decode_ok);

  // ===========================================================================
  // Error response on each DMA client
  // ===========================================================================
  logic read_err;
  logic write_err;

  assign read_err  = rst_n && rvalid && rready && rresp[1];
  assign write_err = rst_n && bvalid && bready && bresp[1];

  c_read_err_descriptor :
  cover property (@(posedge clk) read_err && rid == 4'd0);
  c_read_err_input :
  cover property (@(posedge clk) read_err && rid == 4'd1);
  c_read_err_harq :
  cover property (@(posedge clk) read_err && rid == 4'd2);
  c_read_err_table :
  cover property (@(posedge clk) read_err && rid == 4'd3);
  c_read_err_encoder :
  cover property (@(posedge clk) read_err && rid == 4'd4);
  c_write_err_harq :
  cover property (@(posedge clk) write_err && bid == 4'd0);
  c_write_err_hard :
  cover property (@(posedge clk) write_err && bid == 4'd1);
  c_write_err_soft :
  cover property (@(posedge clk) write_err && bid == 4'd2);
  c_write_err_record :
  cover property (@(posedge clk) write_err && bid == 4'd3);
  c_write_err_encoder :
  cover property (@(posedge clk) write_err && bid == 4'd4);

  // ===========================================================================
  // Interrupt causes and the completion ring
  // ===========================================================================
  c_irq_count :
  cover property (@(posedge clk) rst_n && irq_status[0]);
  c_irq_timer :
  cover property (@(posedge clk) rst_n && irq_status[1]);
  c_irq_error :
  cover property (@(posedge clk) rst_n && irq_status[2]);
  c_irq_cpl_write :
  cover property (@(posedge clk) rst_n && irq_status[3]);

  logic [15:0] size_mask;
  logic        cpl_full;

  assign size_mask = ~(16'hFFFF << cpl_size);
  assign cpl_full  = ((cpl_prod + 16'd1) & size_mask) == cpl_cons;

  c_cpl_full_stall :
  cover property (@(posedge clk) rst_n && cpl_full && (dec_done_valid || enc_done_valid));

  // ===========================================================================
  // Decode jobs that completed
  // ===========================================================================
  logic done_ok;

  assign done_ok = rst_n && done_valid && done_ready && done_status == 8'd0;

  c_windows_1 :
  cover property (@(posedge clk) done_ok && done_windows == 4'd1);
  c_windows_2 :
  cover property (@(posedge clk) done_ok && done_windows == 4'd2);
  c_windows_4 :
  cover property (@(posedge clk) done_ok && done_windows == 4'd4);
  c_windows_8 :
  cover property (@(posedge clk) done_ok && done_windows == 4'd8);

  c_memory_2 :
  cover property (@(posedge clk) done_ok && done_memory == 2'd2);
  c_memory_3 :
  cover property (@(posedge clk) done_ok && done_memory == 2'd3);
  c_k_40 :
  cover property (@(posedge clk) done_ok && done_k == 13'd40);
  c_k_6144 :
  cover property (@(posedge clk) done_ok && done_k == 13'd6144);
  c_period_1 :
  cover property (@(posedge clk) done_ok && done_period == 6'd1);
  c_period_32 :
  cover property (@(posedge clk) done_ok && done_period == 6'd32);
  c_harq_off :
  cover property (@(posedge clk) done_ok && done_harq == 2'd0);
  c_harq_store :
  cover property (@(posedge clk) done_ok && done_harq == 2'd1);
  c_harq_combine :
  cover property (@(posedge clk) done_ok && done_harq == 2'd2);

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

  c_repetition_2_wraps :
  cover property (@(posedge clk) done_ok && int'(done_e) > 2 * sent);

endmodule
