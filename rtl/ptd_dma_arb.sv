// =============================================================================
// ptd_dma_arb.sv : round-robin burst arbiter
// =============================================================================

module ptd_dma_arb #(
    parameter int unsigned CLIENTS = 5
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [CLIENTS-1:0] request,
    input  logic               enable,
    output logic [CLIENTS-1:0] grant
);

  // Clients above the last winner go first
  logic [CLIENTS-1:0] above_q;
  logic [CLIENTS-1:0] masked;
  logic [CLIENTS-1:0] pick;

  assign masked = request & above_q;
  assign pick   = (masked != '0) ? masked : request;
  assign grant  = enable ? (pick & (~pick + 1'b1)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (grant != '0) begin
      above_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
