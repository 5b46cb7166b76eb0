// =============================================================================
// ptd_derm_pkg.sv : load-stage chunk format and LLR arithmetic
// =============================================================================

package ptd_derm_pkg;
  import ptd_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned ROW_LANES = CH_STEPS_ROW;
  localparam int unsigned HALF_ROW = ROW_LANES / 2;
  localparam int unsigned LEN_W = $clog2(ROW_LANES) + 1;
  localparam int unsigned LANE_W = $clog2(ROW_LANES);
  localparam int unsigned PHASE_W = 6;
  localparam int unsigned PATTERN_W = 96;
  localparam int unsigned SUBWIN_W = 8;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned TWO_M_W = 3;

  typedef logic [ROW_LANES-1:0][LLR_IN_W-1:0] lanes_t;
  typedef logic [TAIL_LLRS-1:0][LLR_IN_W-1:0] tail_t;

  // Circular-buffer regions in walk order
  typedef enum logic [1:0] {
    REGION_SYS  = 2'd0,
    REGION_TSYS = 2'd1,
    REGION_PAR  = 2'd2,
    REGION_TPAR = 2'd3
  } region_e;

  // Walk step of up to 32 consecutive positions
  typedef struct packed {
    region_e              region;
    logic [LEN_W-1:0]     len;
    logic [LEN_W-1:0]     skip;
    logic [PHASE_W-1:0]   phase;
    logic                 upper;
    logic                 unit_last;
    logic                 first_pass;
    logic [CH_BANK_W-1:0] bank;
    logic [SLOT_W-1:0]    slot;
  } chunk_t;

  // Store row write or read-modify-write
  typedef struct packed {
    logic                 rmw;
    logic [CH_BANK_W-1:0] bank;
    logic [CH_ROW_W-1:0]  row;
    lanes_t               data;
  } row_entry_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [CH_ROW_W-1:0] row_of(input ch_field_e field,
                                                 input logic [SLOT_W-1:0] slot);
    return CH_ROW_W'(field) * CH_ROW_W'(CH_ROWS_FIELD) + CH_ROW_W'(slot);
  endfunction

  // Symmetric 8-bit saturation of a 10-bit sum
  function automatic llr_in_t sat8(input logic signed [9:0] value);
    if (value > 10'sd127) return 8'sd127;
    if (value < -10'sd127) return -8'sd127;
    return llr_in_t'(value);
  endfunction

  // sat8(sat8(base) + value), where only base can be -128
  function automatic llr_in_t add_sat8(input llr_in_t base, input llr_in_t value);
    logic signed [9:0] start;
    start = (base == -8'sd128) ? -10'sd127 : 10'(base);
    return sat8(start + 10'(value));
  endfunction

  // Input shift: left with saturation, or right with rounding
  function automatic llr_in_t shift_in(input llr_in_t value, input logic signed [2:0] shift);
    logic signed [11:0] wide;
    wide = 12'(value);
    unique case (shift)
      3'sd1:   wide = wide <<< 1;
      3'sd2:   wide = wide <<< 2;
      3'sd3:   wide = wide <<< 3;
      -3'sd1:  wide = (wide + 12'sd1) >>> 1;
      -3'sd2:  wide = (wide + 12'sd2) >>> 2;
      -3'sd3:  wide = (wide + 12'sd4) >>> 3;
      default: wide = wide;
    endcase
    if (wide > 12'sd127) return 8'sd127;
    if (wide < -12'sd127) return -8'sd127;
    return llr_in_t'(wide);
  endfunction

endpackage
