// =============================================================================
// ptd_soft_rd_chk.sv : soft-output beats only inside a requested stream
// =============================================================================

module ptd_soft_rd_chk (
    input logic clk,
    input logic rst_n,

    input logic soft_start,
    input logic soft_busy,
    input logic soft_valid,
    input logic soft_ready,
    input logic soft_last
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Accepted stream
  // ===========================================================================
  logic        requested;
  int unsigned beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= 1'b0;
      beats     <= 0;
    end else begin
      if (soft_start && !soft_busy) requested <= 1'b1;
      else if (soft_valid && soft_ready && soft_last) requested <= 1'b0;
      if (soft_valid && soft_ready) beats <= beats + 1;
    end
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================
  // The build without soft output never starts a stream, so both rules keep
  // its read port idle.
  a_busy_requested :
  assert property (soft_busy |-> requested)
  else $error("FAIL: soft read port busy without an accepted start");

  a_beat_in_stream :
  assert property (soft_valid |-> soft_busy && requested)
  else $error("FAIL: soft read port presents a beat outside a stream");

  final $display("ptd_soft_rd_chk: %0d soft beats checked", beats);

endmodule

bind ptd_ext_store ptd_soft_rd_chk u_soft_rd_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .soft_start(soft_rd.start),
    .soft_busy (soft_rd.busy),
    .soft_valid(soft_rd.valid),
    .soft_ready(soft_rd.ready),
    .soft_last (soft_rd.last)
);
