// =============================================================================
// ptd_dma_wr_chk.sv : write engine W order and drop invariants
// =============================================================================

module ptd_dma_wr_chk #(
    parameter int unsigned MAX_BURSTS  = 8,
    parameter int unsigned ORDER_PTR_W = 3,
    parameter int unsigned COUNT_W     = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   order_push,
    input logic [ORDER_PTR_W-1:0] order_wr_q,
    input logic [ORDER_PTR_W-1:0] order_rd_q,
    input logic [    COUNT_W-1:0] order_count,
    input logic [ MAX_BURSTS-1:0] release_q,
    input logic                   aw_empty,
    input logic                   aw_stop_client,
    input logic                   aw_shown,
    input logic [ORDER_PTR_W-1:0] aw_order_slot,
    input logic                   drop
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Order slots
  // ===========================================================================
  if ((1 << ORDER_PTR_W) == MAX_BURSTS) begin : g_pointers
    order_pointers :
    assert property (ORDER_PTR_W'(order_wr_q - order_rd_q) == ORDER_PTR_W'(order_count))
    else
      $error(
          "FAIL: W order pointers %0d and %0d with %0d entries", order_wr_q, order_rd_q, order_count
      );
  end

  // The AW side writes the flags of a slot that no grant can take yet
  slot_apart :
  assert property (order_push && !aw_empty && aw_stop_client && (aw_shown || drop)
      |-> order_wr_q != aw_order_slot)
  else $error("FAIL: grant into W order slot %0d while its burst waits on AW", order_wr_q);

  // ===========================================================================
  // Stopping clients
  // ===========================================================================
  // A burst whose W beats have started is never dropped from AW
  drop_unsent :
  assert property (drop |-> !release_q[aw_order_slot])
  else $error("FAIL: burst dropped from AW after its W beats started");

endmodule

bind ptd_dma_wr ptd_dma_wr_chk #(
    .MAX_BURSTS (MAX_BURSTS),
    .ORDER_PTR_W(ORDER_PTR_W),
    .COUNT_W    ($clog2(MAX_BURSTS + 1))
) u_wr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .order_push    (grant != '0),
    .order_wr_q    (order_wr_q),
    .order_rd_q    (order_rd_q),
    .order_count   (order_count),
    .release_q     (release_q),
    .aw_empty      (aw_empty),
    .aw_stop_client(STOP[aw_head.client]),
    .aw_shown      (m_axi_awvalid),
    .aw_order_slot (aw_head.order_slot),
    .drop          (drop)
);
