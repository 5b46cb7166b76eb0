// =============================================================================
// ptd_cov_cpl.sv : cover points of the completion record writes
// =============================================================================

module ptd_cov_cpl #(
    parameter int unsigned BURST_BITS  = 4,
    parameter int unsigned FLIGHT_BITS = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic [ BURST_BITS-1:0] burst,
    input logic [FLIGHT_BITS-1:0] in_flight,
    input logic                   rsp_take,
    input logic                   rsp_err
);

  c_cpl_several_records :
  cover property (@(posedge clk) rst_n && start && burst >= BURST_BITS'(2));
  c_cpl_writes_in_flight :
  cover property (@(posedge clk) rst_n && in_flight >= FLIGHT_BITS'(2));
  c_cpl_error_write_queued :
  cover property (@(posedge clk) rst_n && rsp_take && rsp_err && in_flight >= FLIGHT_BITS'(2));

endmodule
