// =============================================================================
// ptd_derm_rows.sv : row FIFO and channel-store write sequencer
// =============================================================================

module ptd_derm_rows
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // rows from the expander
    input  logic       [1:0] push,
    input  row_entry_t [1:0] entry,
    output logic             room,
    output logic             idle,

    // channel-store port
    output logic                   we,
    output logic   [CH_BANK_W-1:0] bank,
    output logic   [ CH_ROW_W-1:0] row,
    output lanes_t                 data,
    output logic                   re,
    output logic   [CH_BANK_W-1:0] rbank,
    output logic   [ CH_ROW_W-1:0] rrow,
    input  lanes_t                 rdata
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  // ===========================================================================
  // FIFO
  // ===========================================================================
  row_entry_t [DEPTH-1:0] fifo_q;
  logic [PTR_W-1:0] wptr_q;
  logic [PTR_W-1:0] rptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] pushes;
  logic pop;
  row_entry_t head;

  assign pushes = COUNT_W'(push[0]) + COUNT_W'(push[1]);
  assign head   = fifo_q[rptr_q];
  assign room   = (count_q <= COUNT_W'(DEPTH - 2));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      wptr_q  <= wptr_q + PTR_W'(pushes);
      rptr_q  <= rptr_q + PTR_W'(pop);
      count_q <= count_q + pushes - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push[0]) begin
      fifo_q[wptr_q] <= entry[0];
    end
    if (push[1]) begin
      fifo_q[wptr_q+PTR_W'(push[0])] <= entry[1];
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // Read-modify-write issues two reads and then two writes. A write waits for
  // its registered read data and has the port ahead of any new read.
  logic read_valid_q;
  logic write_valid_q;
  logic [CH_BANK_W-1:0] read_bank_q;
  logic [CH_ROW_W-1:0] read_row_q;
  lanes_t read_data_q;
  logic [CH_BANK_W-1:0] write_bank_q;
  logic [CH_ROW_W-1:0] write_row_q;
  lanes_t write_data_q;
  lanes_t held_q;
  logic head_valid;
  lanes_t merged;

  assign head_valid = (count_q != '0);

  always_comb begin
    for (int i = 0; i < ROW_LANES; i++) begin
      merged[i] = add_sat8(held_q[i], write_data_q[i]);
    end
  end

  always_comb begin
    we    = 1'b0;
    bank  = head.bank;
    row   = head.row;
    data  = head.data;
    re    = 1'b0;
    rbank = head.bank;
    rrow  = head.row;
    pop   = 1'b0;
    if (write_valid_q) begin
      we   = 1'b1;
      bank = write_bank_q;
      row  = write_row_q;
      data = merged;
    end else if (head_valid && !head.rmw) begin
      we  = 1'b1;
      pop = 1'b1;
    end else if (head_valid) begin
      re  = 1'b1;
      pop = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= re;
      write_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      read_bank_q <= head.bank;
      read_row_q  <= head.row;
      read_data_q <= head.data;
    end
    if (read_valid_q) begin
      write_bank_q <= read_bank_q;
      write_row_q  <= read_row_q;
      write_data_q <= read_data_q;
      held_q       <= rdata;
    end
  end

  assign idle = !head_valid && !read_valid_q && !write_valid_q;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (DEPTH < 2 || !is_pow2(DEPTH)) begin : g_depth_check
    $error("DEPTH must be a power of two, at least 2");
  end

endmodule
