// =============================================================================
// ptd_dma_arb_chk.sv : burst arbiter grants and round-robin wait
// =============================================================================

module ptd_dma_arb_chk #(
    parameter int unsigned CLIENTS = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [CLIENTS-1:0] request,
    input logic               enable,
    input logic [CLIENTS-1:0] grant
);

  localparam int unsigned WAIT_W = $clog2(CLIENTS + 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Grants
  // ===========================================================================
  one_grant :
  assert property ($onehot0(grant))
  else $error("FAIL: arbiter grants %b at once", grant);

  grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("FAIL: grant %b without a request (%b)", grant, request);

  grant_when_enabled :
  assert property (enable && request != '0 |-> grant != '0)
  else $error("FAIL: no grant for requests %b while enabled", request);

  no_grant_disabled :
  assert property (!enable |-> grant == '0)
  else $error("FAIL: grant %b while disabled", grant);

  // ===========================================================================
  // Round-robin wait
  // ===========================================================================
  // A client that keeps its request sees at most one grant to each other
  // client before its own.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_wait
    logic [WAIT_W-1:0] others_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[c] || grant[c]) begin
        others_q <= '0;
      end else if (grant != '0 && others_q != WAIT_W'(CLIENTS)) begin
        others_q <= others_q + 1'b1;
      end
    end

    bounded_wait :
    assert property (others_q < WAIT_W'(CLIENTS))
    else $error("FAIL: client %0d waited through %0d grants to others", c, CLIENTS);
  end

endmodule

bind ptd_dma_arb ptd_dma_arb_chk #(
    .CLIENTS(CLIENTS)
) u_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .enable (enable),
    .grant  (grant)
);
