// =============================================================================
// ptd_dma_rd_idle.sv : tie-off for an unused DMA read client
// =============================================================================

module ptd_dma_rd_idle (
    ptd_dma_rd_if.client port
);

  assign port.req_valid  = 1'b0;
  assign port.req_addr   = '0;
  assign port.req_len    = '0;
  assign port.data_ready = 1'b1;

endmodule
