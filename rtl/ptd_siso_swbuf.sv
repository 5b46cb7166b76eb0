// =============================================================================
// ptd_siso_swbuf.sv : two-set sub-window buffer in flops
// =============================================================================

module ptd_siso_swbuf
  import ptd_pkg::*;
  import ptd_siso_pkg::*;
#(
    parameter int unsigned WIDTH    = 8,
    parameter bit          READ_REG = 1'b1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     wr_valid,
    input  logic                     wr_set,
    input  logic [PAIR_IN_SUB_W-1:0] wr_index,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_set,
    input  logic [PAIR_IN_SUB_W-1:0] rd_index,
    output logic [        WIDTH-1:0] rd_data
);

  logic [1:0][SUBWIN_PAIRS-1:0][WIDTH-1:0] store;

  always_ff @(posedge clk) begin
    if (en && wr_valid) store[wr_set][wr_index] <= wr_data;
  end

  if (READ_REG) begin : g_read_reg
    always_ff @(posedge clk) begin
      if (en) rd_data <= store[rd_set][rd_index];
    end
  end else begin : g_read_comb
    assign rd_data = store[rd_set][rd_index];
  end

endmodule
