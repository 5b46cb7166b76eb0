// =============================================================================
// ptd_enc_rsc.sv : recursive systematic constituent, 16 steps per cycle
// =============================================================================

// The 16-step zero-state response is formed one cycle ahead. Only the three
// state bits then close a loop. The trellis travels with each group, because
// the groups of two jobs can follow each other without a gap.
module ptd_enc_rsc
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // one group of input bits and the trellis of its job
    input logic                        in_valid,
    input logic                        in_first,
    input logic                        in_last,
    input logic                        in_half,
    input logic        [ENC_LANES-1:0] in_bits,
    input impulse_t                    in_impulse,
    input state_rows_t                 in_state_rows,
    input logic        [  STATE_W-1:0] in_feedback,
    input logic        [   POLY_W-1:0] in_poly_ff,

    // parity of the group, and after the last group the tail bits
    output logic                 out_valid,
    output logic [ENC_LANES-1:0] out_parity,
    output logic [2*MEM_MAX-1:0] out_tail
);

  // ===========================================================================
  // Zero-state response
  // ===========================================================================
  logic        [ENC_LANES-1:0] zero_state;
  logic        [ENC_LANES-1:0] zero_state_q;
  logic                        valid_q;
  logic                        first_q;
  logic                        last_q;
  logic                        half_q;
  state_rows_t                 state_rows_q;
  logic        [  STATE_W-1:0] feedback_q;
  logic        [   POLY_W-1:0] poly_ff_q;

  always_comb begin
    for (int k = 0; k < ENC_LANES; k++) begin
      zero_state[k] = 1'b0;
      for (int j = 0; j <= k; j++) begin
        zero_state[k] = zero_state[k] ^ (in_bits[j] & in_impulse[k-j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      zero_state_q <= zero_state;
      first_q      <= in_first;
      last_q       <= in_last;
      half_q       <= in_half;
      state_rows_q <= in_state_rows;
      feedback_q   <= in_feedback;
      poly_ff_q    <= in_poly_ff;
    end
  end

  // ===========================================================================
  // State loop and parity
  // ===========================================================================
  logic [  STATE_W-1:0] state;
  logic [  STATE_W-1:0] start_state;
  logic [  STATE_W-1:0] next_state;
  logic [ENC_LANES+2:0] feedback;
  logic [ENC_LANES-1:0] parity;

  assign start_state = first_q ? '0 : state;

  // feedback[k + 3] is a_k, and the three bits below are the start state
  always_comb begin
    feedback[2:0] = {start_state[0], start_state[1], start_state[2]};
    for (int k = 0; k < ENC_LANES; k++) begin
      feedback[k+3] = zero_state_q[k] ^ (^(state_rows_q[k] & start_state));
    end
    for (int k = 0; k < ENC_LANES; k++) begin
      parity[k] = (poly_ff_q[0] & feedback[k+3]) ^ (poly_ff_q[1] & feedback[k+2])
                ^ (poly_ff_q[2] & feedback[k+1]) ^ (poly_ff_q[3] & feedback[k]);
    end
  end

  assign next_state = half_q ? {feedback[8], feedback[9], feedback[10]}
                             : {feedback[16], feedback[17], feedback[18]};

  // ===========================================================================
  // Tail
  // ===========================================================================
  // Each tail step feeds back the register so that a = 0. Bits 0 to m-1 are
  // the tail systematic bits and bits MEM_MAX to MEM_MAX+m-1 the tail parity.
  logic [2*MEM_MAX-1:0] tail;

  always_comb begin
    logic [STATE_W-1:0] r;
    r = next_state;
    for (int i = 0; i < MEM_MAX; i++) begin
      tail[i]         = ^(feedback_q & r);
      tail[MEM_MAX+i] = ^(poly_ff_q[POLY_W-1:1] & r);
      r               = {r[1:0], 1'b0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      out_parity <= parity;
      state      <= next_state;
      out_tail   <= last_q ? tail : '0;
    end
  end

endmodule
