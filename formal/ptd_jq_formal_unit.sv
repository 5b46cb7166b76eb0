// =============================================================================
// ptd_jq_formal_unit.sv : free in-order job pipeline for proofs
// =============================================================================

module ptd_jq_formal_unit
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic calm,
    input logic accept,
    input logic finish,
    input logic fail,

    ptd_job_if.dst job_in,
    ptd_job_if.src done
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  // ===========================================================================
  // Jobs in flight
  // ===========================================================================
  // Only the fields that reach the completion record's ring order are kept.
  // Every other field of a finished job reads as zero.
  ring_e     [DEPTH-1:0] rings;
  ring_idx_t [DEPTH-1:0] indexes;
  status_e   [DEPTH-1:0] states;
  logic      [PTR_W-1:0] head;
  logic      [PTR_W-1:0] tail;
  logic      [  PTR_W:0] count;
  logic                  offering;
  logic                  failed;
  logic                  push;
  logic                  pop;

  assign job_in.ready = count != (PTR_W + 1)'(DEPTH) && (calm || accept);
  assign push         = job_in.valid && job_in.ready;
  assign pop          = done.valid && done.ready;
  assign done.valid   = offering;

  // A job that passed its checks can still end on a DMA error
  always_comb begin
    done.job            = '0;
    done.job.ring       = rings[head];
    done.job.ring_index = indexes[head];
    done.job.status     = states[head];
    if (failed && states[head] == ST_OK) done.job.status = ST_DMA_ERR;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      count    <= '0;
      offering <= 1'b0;
      failed   <= 1'b0;
    end else begin
      if (push) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);

      if (pop) begin
        offering <= 1'b0;
      end else if (!offering && count != '0 && (calm || finish)) begin
        offering <= 1'b1;
        failed   <= !calm && fail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      rings[tail]   <= job_in.job.ring;
      indexes[tail] <= job_in.job.ring_index;
      states[tail]  <= job_in.job.status;
    end
  end

endmodule
