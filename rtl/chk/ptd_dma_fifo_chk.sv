// =============================================================================
// ptd_dma_fifo_chk.sv : DMA FIFO overflow and underflow
// =============================================================================

module ptd_dma_fifo_chk #(
    parameter int unsigned DEPTH   = 2,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); no_overflow :
  assert property (push |-> count < COUNT_W'(DEPTH))
  else $error("FAIL: push into a full %0d-entry FIFO", DEPTH);

  no_underflow :
  assert property (pop |-> count != '0)
  else $error("FAIL: pop from an empty FIFO");

  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_range
    count_range :
    assert property (count <= COUNT_W'(DEPTH))
    else $error("FAIL: FIFO count %0d above depth %0d", count, DEPTH);
  end

endmodule

bind ptd_dma_fifo ptd_dma_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
