// =============================================================================
// ptd_cov_perm.sv : cover points of the table-mode conflict queue
// =============================================================================

module ptd_cov_perm #(
    parameter int unsigned LANE_COUNT = 16
) (
    input logic clk,
    input logic rst_n,
    input logic table_mode,

    // read side
    input logic                  addr_valid,
    input logic                  addr_ready,
    input logic [LANE_COUNT-1:0] rd_pending,
    input logic [LANE_COUNT-1:0] rd_blocked,

    // write side
    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic [LANE_COUNT-1:0] wr_pending,
    input logic [LANE_COUNT-1:0] wr_blocked
);

  // The queue is full when every lane of the held beat is still waiting
  c_table_read_queue_full :
  cover property (@(posedge clk)
      rst_n && table_mode && (&rd_pending) && (rd_pending & rd_blocked) != '0);
  c_table_read_stall :
  cover property (@(posedge clk)
      rst_n && table_mode && addr_valid && !addr_ready && (rd_pending & rd_blocked) != '0);
  c_table_write_queue_full :
  cover property (@(posedge clk)
      rst_n && table_mode && (&wr_pending) && (wr_pending & wr_blocked) != '0);
  c_table_write_stall :
  cover property (@(posedge clk) rst_n && table_mode && wr_valid && !wr_ready);

endmodule
