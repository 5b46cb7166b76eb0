// =============================================================================
// ptd_jq_formal_unit.sv : abstract in-order job pipeline for proofs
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

  job_t [DEPTH-1:0] jobs;
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [  PTR_W:0] count;
  logic             offering;
  logic             failed;
  logic             push;
  logic             pop;

  assign job_in.ready = count != (PTR_W + 1)'(DEPTH) && (calm || accept);
  assign push         = job_in.valid && job_in.ready;
  assign pop          = done.valid && done.ready;
  assign done.valid   = offering;

  // A job that passed its checks can still end on a DMA error
  always_comb begin
    done.job = jobs[head];
    if (failed && jobs[head].status == ST_OK) done.job.status = ST_DMA_ERR;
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
    if (push) jobs[tail] <= job_in.job;
  end

endmodule
