// =============================================================================
// ptd_siso_pkg.sv : SISO engine widths, types and trellis wiring
// =============================================================================

package ptd_siso_pkg;
  import ptd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned RADIX         = 4;
  localparam int unsigned PATHS         = STATES * RADIX;
  localparam int unsigned PATH_W        = $clog2(PATHS);
  localparam int unsigned GAMMA_W       = 8;
  localparam int unsigned BRANCH_W      = 9;
  localparam int unsigned PATH_METRIC_W = 12;
  localparam int unsigned EXT_PROD_W    = 18;
  localparam int unsigned PAIR_W        = 12;
  localparam int unsigned PAIR_IN_SUB_W = $clog2(SUBWIN_PAIRS);
  localparam int unsigned SUB_IDX_W     = PAIR_W - PAIR_IN_SUB_W;
  localparam int unsigned SUB_CNT_W     = SUB_IDX_W + 1;
  localparam int unsigned SOFT_SAT      = 127;
  // verilog_format: on

  typedef logic signed [GAMMA_W-1:0] gamma_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;
  typedef logic signed [PATH_METRIC_W-1:0] path_metric_t;
  typedef logic signed [APP_W-1:0] app_t;
  typedef metric_t [STATES-1:0] metric_vec_t;

  // Input and parity bits of both steps of a two-step path
  typedef struct packed {
    logic u0;
    logic p0;
    logic u1;
    logic p1;
  } label_t;

  // Fields that pass through the engine untouched
  typedef struct packed {
    llr_ch_t [1:0]       ls;
    logic [1:0][K_W-1:0] addr;
    logic [1:0]          hd;
  } pair_pass_t;

  // Step pair as held in the sub-window buffer
  typedef struct packed {
    ext_t    [1:0] lsa;
    llr_ch_t [1:0] lp;
    pair_pass_t    pass;
  } pair_data_t;

  // Fields carried beside the LLR pipeline
  typedef struct packed {
    ext_t [1:0] lsa;
    pair_pass_t pass;
  } pair_side_t;

  // ===========================================================================
  // Trellis wiring
  // ===========================================================================
  // A path is the state at the even step and the two register inputs a0 and
  // a1, packed as {state, a0, a1}. It ends in {state[0], a0, a1}, so the four
  // paths into state d come from states {c, d[2]} and are {c, d}.
  function automatic int unsigned fwd_path(input int unsigned state, input int unsigned cand);
    return (cand << STATE_W) | state;
  endfunction

  function automatic int unsigned bwd_path(input int unsigned state, input int unsigned cand);
    return (state << 2) | cand;
  endfunction

  function automatic int unsigned path_src(input int unsigned path);
    return path >> 2;
  endfunction

  function automatic int unsigned path_dst(input int unsigned path);
    return ((path >> 2) & 1) << 2 | (path & 3);
  endfunction

  // Metrics relative to state 0
  function automatic metric_vec_t normalise(input metric_vec_t metric);
    metric_vec_t rel;
    for (int s = 0; s < STATES; s++) rel[s] = metric[s] - metric[0];
    return rel;
  endfunction

endpackage
