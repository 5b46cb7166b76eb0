// =============================================================================
// ptd_enc_wqueue.sv : circular-buffer word write queue, two in one out
// =============================================================================

module ptd_enc_wqueue
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,

    // up to two words per cycle, the high one after the low one
    input logic                       low_valid,
    input logic     [WORD_ADDR_W-1:0] low_addr,
    input cb_word_t                   low_data,
    input logic                       low_close,
    input logic                       high_valid,
    input logic     [WORD_ADDR_W-1:0] high_addr,
    input cb_word_t                   high_data,

    // one RAM write per cycle
    output logic                       we,
    output logic     [WORD_ADDR_W-1:0] waddr,
    output cb_word_t                   wdata,
    output logic                       close
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] addr;
    cb_word_t               data;
    logic                   close;
  } entry_t;

  entry_t [DEPTH-1:0] entries;
  logic   [PTR_W-1:0] wr_ptr;
  logic   [PTR_W-1:0] rd_ptr;
  logic   [  PTR_W:0] count;
  logic   [      1:0] pushes;
  logic               pop;

  assign pushes = 2'(low_valid) + 2'(high_valid);
  assign pop    = count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(pushes);
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + (PTR_W + 1)'(pushes) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid) begin
      entries[wr_ptr] <= '{addr: low_addr, data: low_data, close: low_close};
    end
    if (high_valid) begin
      entries[wr_ptr+PTR_W'(low_valid)] <= '{addr: high_addr, data: high_data, close: 1'b1};
    end
  end

  assign we    = pop;
  assign waddr = entries[rd_ptr].addr;
  assign wdata = entries[rd_ptr].data;
  assign close = pop && entries[rd_ptr].close;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (DEPTH < 2 || !is_pow2(DEPTH)) begin : g_depth_check
    $error("DEPTH must be a power of two, at least 2");
  end

endmodule
