// =============================================================================
// ptd_array_pkg.sv : decode stage widths and window mapping
// =============================================================================

package ptd_array_pkg;
  import ptd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned SUBWIN_CNT_W = 8;  // up to 192 sub-windows
  localparam int unsigned PAIR_CNT_W = 12;  // up to 3,072 pairs
  localparam int unsigned CHUNK_W = 3;
  localparam int unsigned POOL_ROWS = 2 * BOUNDARY_ROWS;
  localparam int unsigned POOL_ROW_W = $clog2(POOL_ROWS);
  localparam int unsigned VEC_W = STATES * METRIC_W;
  localparam int unsigned PAIR_IN_ROW_W = $clog2(SUBWIN_PAIRS);

  typedef metric_t [STATES-1:0] state_vec_t;
  typedef logic [SUBWIN_CNT_W-1:0] subwin_t;

  // Block start (state 0 at zero, every other state at -256)
  localparam metric_t METRIC_LOW = metric_t'(START_LOW);

  // ===========================================================================
  // Window mapping
  // ===========================================================================
  // Sub-window n of a window sits in group member n div 24 at offset n mod 24
  function automatic logic [CHUNK_W-1:0] chunk_of(input subwin_t subwin);
    // verilog_format: off
    return (subwin >= 8'd168) ? 3'd7 :
           (subwin >= 8'd144) ? 3'd6 :
           (subwin >= 8'd120) ? 3'd5 :
           (subwin >= 8'd96)  ? 3'd4 :
           (subwin >= 8'd72)  ? 3'd3 :
           (subwin >= 8'd48)  ? 3'd2 :
           (subwin >= 8'd24)  ? 3'd1 : 3'd0;
    // verilog_format: on
  endfunction

  function automatic logic [BOUNDARY_W-1:0] offset_of(input subwin_t subwin);
    subwin_t base;
    unique case (chunk_of(
        subwin
    ))
      3'd7:    base = 8'd168;
      3'd6:    base = 8'd144;
      3'd5:    base = 8'd120;
      3'd4:    base = 8'd96;
      3'd3:    base = 8'd72;
      3'd2:    base = 8'd48;
      3'd1:    base = 8'd24;
      default: base = 8'd0;
    endcase
    return BOUNDARY_W'(subwin - base);
  endfunction

  // Bank (or boundary store) used by engine 'engine' for group member 'chunk'.
  // Engines at or above the window count are idle and get their own index, so
  // synthesis keeps only the banks an engine can really reach.
  function automatic logic [ENGINE_W-1:0] bank_of(input int unsigned engine,
                                                  input logic [WIN_COUNT_W-1:0] windows,
                                                  input logic [CHUNK_W-1:0] chunk);
    logic [ENGINE_W-1:0] own;
    own = ENGINE_W'(engine);
    unique case (windows)
      4'd1:    return (engine == 0) ? chunk : own;
      4'd2:    return (engine < 2) ? {own[0], chunk[1:0]} : own;
      4'd4:    return (engine < 4) ? {own[1:0], chunk[0]} : own;
      default: return own;
    endcase
  endfunction

  // Chunk bits that select a bank inside a window group
  function automatic logic [CHUNK_W-1:0] chunk_mask(input logic [WIN_COUNT_W-1:0] windows);
    unique case (windows)
      4'd1:    return 3'd7;
      4'd2:    return 3'd3;
      4'd4:    return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  // ===========================================================================
  // Channel LLR
  // ===========================================================================
  // d = sat6((A + 2^(t-1)) >> t), or sat6(A) for t = 0
  function automatic llr_ch_t channel_llr(input logic [LLR_IN_W-1:0] stored,
                                          input logic [1:0] shift);
    logic signed [LLR_IN_W:0] rounded;
    logic signed [LLR_IN_W:0] shifted;
    rounded = $signed({stored[LLR_IN_W-1], stored});
    unique case (shift)
      2'd1:    rounded = rounded + 9'sd1;
      2'd2:    rounded = rounded + 9'sd2;
      2'd3:    rounded = rounded + 9'sd4;
      default: rounded = rounded;
    endcase
    shifted = rounded >>> shift;
    if (shifted > 9'sd31) return llr_ch_t'(LLR_CH_SAT);
    if (shifted < -9'sd31) return llr_ch_t'(-LLR_CH_SAT);
    return llr_ch_t'(shifted);
  endfunction

endpackage
