// =============================================================================
// ptd_dma_wr_idle.sv : tie-off for an unused DMA write client
// =============================================================================

module ptd_dma_wr_idle (
    ptd_dma_wr_if.client port
);

  assign port.req_valid  = 1'b0;
  assign port.req_addr   = '0;
  assign port.req_len    = '0;
  assign port.data_valid = 1'b0;
  assign port.data       = '0;
  assign port.data_last  = 1'b0;
  assign port.rsp_ready  = 1'b1;

endmodule
