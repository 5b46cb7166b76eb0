// =============================================================================
// ptd_cov_dma.sv : cover points of a DMA client transfer queue
// =============================================================================

module ptd_cov_dma #(
    parameter bit          WRITE     = 1'b0,
    parameter int unsigned USED_BITS = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [USED_BITS-1:0] used,
    input logic                 error
);

  // First error of a transfer while the client holds another transfer
  c_read_error_queued :
  cover property (@(posedge clk) rst_n && !WRITE && error && used >= USED_BITS'(2));
  c_write_error_queued :
  cover property (@(posedge clk) rst_n && WRITE && error && used >= USED_BITS'(2));

endmodule
