// =============================================================================
// ptd_rm_setup.sv : puncture pattern and phases for each buffer
// =============================================================================

module ptd_rm_setup
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job, computed for one of the two buffers
    input  logic                      start,
    input  logic                      set,
    input  k_t                        k,
    input  logic       [         1:0] memory,
    input  cb_windex_t                start_word,
    input  logic       [  MASK_W-1:0] punct_mask,
    input  logic       [PERIOD_W-1:0] punct_period,
    input  logic                      free,
    input  logic                      free_set,
    output logic                      busy,

    // parameters of each buffer
    output logic [1:0]                ready,
    output logic [1:0][PATTERN_W-1:0] pattern,
    output logic [1:0][  PHASE_W-1:0] phase_step,
    output logic [1:0][  PHASE_W-1:0] phase_boundary,
    output logic [1:0][  PHASE_W-1:0] phase_start
);

  localparam int unsigned REDUCE_W = NCB_W;
  localparam int unsigned WIDE_W = REDUCE_W + PERIOD_W;
  localparam int unsigned STEPS = REDUCE_W;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned DOUBLINGS = $clog2(PATTERN_W);
  localparam int unsigned SPAN_W = PERIOD_W + DOUBLINGS;

  typedef logic [WIDE_W-1:0] wide_t;

  logic                  job_set;
  logic  [ PERIOD_W-1:0] period;
  logic  [   STEP_W-1:0] step;
  logic  [PATTERN_W-1:0] repeat_value;
  logic  [   SPAN_W-1:0] span;
  wide_t                 rem_step;
  wide_t                 rem_boundary;
  wide_t                 rem_start;
  wide_t                 divisor;

  // ===========================================================================
  // Start values
  // ===========================================================================
  k_t                    boundary;
  logic  [CB_WORD_W-1:0] boundary_word;
  logic  [PATTERN_W-1:0] first_period;

  assign boundary      = k + k_t'({memory, 1'b0});
  assign boundary_word = CB_WORD_W'(boundary >> CB_OFS_W);

  always_comb begin
    first_period = '0;
    for (int i = 0; i < MASK_W; i++) begin
      first_period[i] = (PERIOD_W'(i) < punct_period) && punct_mask[i];
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      ready <= '0;
      step  <= '0;
    end else begin
      if (free) ready[free_set] <= 1'b0;
      if (start) begin
        busy       <= 1'b1;
        ready[set] <= 1'b0;
        step       <= '0;
      end else if (busy) begin
        step <= step + 1'b1;
        if (step == STEP_W'(STEPS - 1)) begin
          busy           <= 1'b0;
          ready[job_set] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Pattern by doubling
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (start) begin
      job_set      <= set;
      period       <= punct_period;
      repeat_value <= first_period;
      span         <= SPAN_W'(punct_period);
    end else if (busy && step < STEP_W'(DOUBLINGS)) begin
      repeat_value <= repeat_value | (repeat_value << span);
      span         <= span << 1;
    end
  end

  // ===========================================================================
  // Remainders
  // ===========================================================================
  // Bit j of the word at 64 w >= K + 2m is sent when pattern bit phase + j is
  // set, with phase = (64 w - K - 2m) mod PUNCT_PERIOD. The remainders take a
  // restoring reduction of one shifted period per cycle.
  always_ff @(posedge clk) begin
    if (start) begin
      divisor <= wide_t'(punct_period) << (STEPS - 1);
      rem_step <= wide_t'(CB_WORD);
      rem_boundary <= wide_t'(boundary[CB_OFS_W-1:0]);
      rem_start <= (start_word > boundary_word)
                 ? wide_t'({start_word, CB_OFS_W'(0)}) - wide_t'(boundary) : '0;
    end else if (busy) begin
      if (rem_step >= divisor) rem_step <= rem_step - divisor;
      if (rem_boundary >= divisor) rem_boundary <= rem_boundary - divisor;
      if (rem_start >= divisor) rem_start <= rem_start - divisor;
      divisor <= divisor >> 1;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (busy && step == STEP_W'(STEPS - 1)) begin
      pattern[job_set] <= repeat_value;
      phase_step[job_set] <= PHASE_W'(reduce_last(rem_step));
      phase_start[job_set] <= PHASE_W'(reduce_last(rem_start));
      phase_boundary[job_set] <= (reduce_last(
          rem_boundary
      ) == '0) ? '0 : PHASE_W'(wide_t'(period) - reduce_last(
          rem_boundary
      ));
    end
  end

  // The last reduction step runs here, with the divisor down to the period
  function automatic wide_t reduce_last(input wide_t value);
    return (value >= wide_t'(period)) ? value - wide_t'(period) : value;
  endfunction

endmodule
