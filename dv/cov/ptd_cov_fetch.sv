// =============================================================================
// ptd_cov_fetch.sv : cover points of the descriptor read-ahead
// =============================================================================

module ptd_cov_fetch #(
    parameter int unsigned COUNT_BITS = 4,
    parameter int unsigned FILL_BITS  = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  issue,
    input logic [COUNT_BITS-1:0] issue_count,
    input logic [ FILL_BITS-1:0] fill,
    input logic                  fail
);

  c_fetch_several_descs :
  cover property (@(posedge clk) rst_n && issue && issue_count >= COUNT_BITS'(2));
  c_fetch_reads_in_flight :
  cover property (@(posedge clk) rst_n && fill >= FILL_BITS'(2));
  c_fetch_error_read_queued :
  cover property (@(posedge clk) rst_n && fail && fill >= FILL_BITS'(2));

endmodule
