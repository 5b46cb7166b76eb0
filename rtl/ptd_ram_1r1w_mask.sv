// =============================================================================
// ptd_ram_1r1w_mask.sv : one-read one-write RAM with bit write mask
// =============================================================================

module ptd_ram_1r1w_mask #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wmask,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

`ifdef PTD_ASAP7_MACROS

  ptd_ram_1r1w_asap7 #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macros (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wmask(wmask),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // Read during a write to the same row returns the old contents
  always_ff @(posedge clk) begin
    if (we) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (wmask[i]) mem[waddr][i] <= wdata[i];
      end
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

`endif

endmodule
