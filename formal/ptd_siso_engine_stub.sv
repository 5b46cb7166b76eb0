// =============================================================================
// ptd_siso_engine_stub.sv : engine with free outputs, for array proofs
// =============================================================================

// Stands in for ptd_siso_engine under the same name. busy follows the rule of
// the engine, and done is a register that changes only in a cycle with en
// high, as the last flag of the scaling stage does. done_next and every other
// output are never assigned. The run-end proof script turns them into free
// inputs, and the array miter drives them from its own.
module ptd_siso_engine
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
#(
    parameter int unsigned SUBWIN_IDX_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [ POLY_W-1:0] cfg_poly_fb,
    input logic [ POLY_W-1:0] cfg_poly_ff,
    input logic [    K_W-1:0] cfg_steps,
    input logic [SCALE_W-1:0] cfg_scale,

    input  logic                 en,
    input  logic                 start,
    input  metric_t [STATES-1:0] alpha0,
    output logic                 busy,
    output logic                 done,

    input llr_ch_t [1:0]          in_ls,
    input ext_t    [1:0]          in_la,
    input llr_ch_t [1:0]          in_lp,
    input logic    [1:0][K_W-1:0] in_addr,
    input logic    [1:0]          in_hd,

    output logic                       bend_req,
    output logic    [SUBWIN_IDX_W-1:0] bend_idx,
    input  metric_t [      STATES-1:0] bend_vec,

    output logic                       bstart_valid,
    output logic    [SUBWIN_IDX_W-1:0] bstart_idx,
    output metric_t [      STATES-1:0] bstart_vec,

    output logic                 aend_valid,
    output metric_t [STATES-1:0] aend_vec,

    output logic                         out_valid,
    output logic       [1:0][   K_W-1:0] out_addr,
    output ext_entry_t [1:0]             out_entry,
    output logic       [1:0][SOFT_W-1:0] out_soft,
    output logic       [1:0]             out_flip
);

  logic done_next;

  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (en && start) busy <= 1'b1;
    else if (en && done) busy <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) done <= 1'b0;
    else if (en) done <= done_next;
  end

endmodule
