// =============================================================================
// ptd_ram_1r1w_asap7.sv : 1R1W RAM tiled onto ASAP7 fakeregfile macros
// =============================================================================

module ptd_ram_1r1w_asap7 #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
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

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  localparam int unsigned MACRO_D = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam int unsigned MACRO_W = (MACRO_D == 32) ? 46 : 64;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [        ROWS-1:0][COLS*MACRO_W-1:0] row_data;
  logic [COLS*MACRO_W-1:0]                   wdata_wide;
  logic [COLS*MACRO_W-1:0]                   wmask_wide;
  logic [     MACRO_A-1:0]                   macro_waddr;
  logic [     MACRO_A-1:0]                   macro_raddr;
  logic [       ROW_W-1:0]                   wrow;
  logic [       ROW_W-1:0]                   rrow;
  logic [       ROW_W-1:0]                   rrow_q;

  assign wdata_wide  = (COLS * MACRO_W)'(wdata);
  assign wmask_wide  = (COLS * MACRO_W)'(wmask);
  assign macro_waddr = MACRO_A'(waddr);
  assign macro_raddr = MACRO_A'(raddr);

  if (ROWS > 1) begin : g_row_sel
    assign wrow = waddr[ADDR_W-1-:ROW_W];
    assign rrow = raddr[ADDR_W-1-:ROW_W];
  end else begin : g_one_row
    assign wrow = '0;
    assign rrow = '0;
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rrow_q <= rrow;
    end
  end

  assign rdata = WIDTH'(row_data[rrow_q]);

  // ===========================================================================
  // Macro array
  // ===========================================================================
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic               macro_we;
      logic               macro_re;
      logic [MACRO_W-1:0] macro_rd;

      assign macro_we = we && (wrow == ROW_W'(r));
      assign macro_re = re && (rrow == ROW_W'(r));
      assign row_data[r][c*MACRO_W+:MACRO_W] = macro_rd;

      if (MACRO_D == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (macro_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[c*MACRO_W+:MACRO_W]),
            .wmask_in (wmask_wide[c*MACRO_W+:MACRO_W]),
            .ren_in   (macro_re),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rd)
        );
      end else if (MACRO_D == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (macro_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[c*MACRO_W+:MACRO_W]),
            .wmask_in (wmask_wide[c*MACRO_W+:MACRO_W]),
            .ren_in   (macro_re),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rd)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (macro_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[c*MACRO_W+:MACRO_W]),
            .wmask_in (wmask_wide[c*MACRO_W+:MACRO_W]),
            .ren_in   (macro_re),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rd)
        );
      end
    end
  end

endmodule
