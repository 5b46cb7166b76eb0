// =============================================================================
// ptd_jq_qpp_stub.sv : QPP test with free latency, for proofs
// =============================================================================

// Stands in for ptd_jq_qpp under the same name. The result is exact only for
// the coefficients that the proof's descriptors carry (K = 40 with f1 = 3 and
// f2 = 10 passes, f1 = 2 fails). The latency is 1 to LATENCY_MAX cycles, and
// free_stop is never assigned, and the proof script turns it into a free input.
module ptd_jq_qpp
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic start,
    input  k_t   k,
    input  k_t   f1,
    input  k_t   f2,
    output logic done,
    output logic pass
);

  localparam int unsigned LATENCY_MAX = 4;
  localparam int unsigned COUNT_W = $clog2(LATENCY_MAX);

  logic               free_stop;
  logic               busy;
  logic [COUNT_W-1:0] count;
  logic               result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
    end else if (busy && (free_stop || count == COUNT_W'(LATENCY_MAX - 1))) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      count  <= '0;
      result <= k == K_W'(40) && f1 == K_W'(3) && f2 == K_W'(10);
    end else if (busy) begin
      count <= count + 1'b1;
    end
  end

  assign done = !start && !busy;
  assign pass = result;

endmodule
