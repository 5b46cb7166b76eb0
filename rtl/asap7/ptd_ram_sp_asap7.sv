// =============================================================================
// ptd_ram_sp_asap7.sv : one-port RAM tiled onto ASAP7 fakeram7 macros
// =============================================================================

module ptd_ram_sp_asap7 #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  // Wide arrays use the 256-bit macros, deep narrow ones the 2048x39 macro
  localparam int unsigned MACRO_W = (WIDTH > 64) ? 256 :
                                    (DEPTH > 256) ? 39 : (DEPTH > 128) ? 34 : 64;
  localparam int unsigned MACRO_D = (WIDTH > 64) ? ((DEPTH > 64) ? 256 : 64) :
                                    (DEPTH > 256) ? 2048 : (DEPTH > 128) ? 256 : 128;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [        ROWS-1:0][COLS*MACRO_W-1:0] row_data;
  logic [COLS*MACRO_W-1:0]                   wdata_wide;
  logic [     MACRO_A-1:0]                   macro_addr;
  logic [       ROW_W-1:0]                   row_sel;
  logic [       ROW_W-1:0]                   row_sel_q;

  assign wdata_wide = (COLS * MACRO_W)'(wdata);
  assign macro_addr = MACRO_A'(addr);

  if (ROWS > 1) begin : g_row_sel
    assign row_sel = addr[ADDR_W-1-:ROW_W];
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk) begin
    if (ce && !we) begin
      row_sel_q <= row_sel;
    end
  end

  assign rdata = WIDTH'(row_data[row_sel_q]);

  // ===========================================================================
  // Macro array
  // ===========================================================================
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic               macro_ce;
      logic [MACRO_W-1:0] macro_rd;

      assign macro_ce = ce && (row_sel == ROW_W'(r));
      assign row_data[r][c*MACRO_W+:MACRO_W] = macro_rd;

      if (MACRO_W == 256 && MACRO_D == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_W+:MACRO_W]),
            .rd_out (macro_rd)
        );
      end else if (MACRO_W == 256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_W+:MACRO_W]),
            .rd_out (macro_rd)
        );
      end else if (MACRO_W == 39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_W+:MACRO_W]),
            .rd_out (macro_rd)
        );
      end else if (MACRO_W == 34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_W+:MACRO_W]),
            .rd_out (macro_rd)
        );
      end else begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_W+:MACRO_W]),
            .rd_out (macro_rd)
        );
      end
    end
  end

endmodule
