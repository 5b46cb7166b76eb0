// =============================================================================
// ptd_enc_rsc.sv : recursive systematic constituent, 16 steps per cycle
// =============================================================================

// The 16-step zero-state response is formed one cycle ahead. Only the three
// state bits then close a loop.
module ptd_enc_rsc
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // trellis of the job
    input impulse_t                 impulse,
    input state_rows_t              state_rows,
    input logic        [POLY_W-1:0] poly_ff,

    // one group of input bits
    input logic                 in_valid,
    input logic                 in_first,
    input logic                 in_half,
    input logic [ENC_LANES-1:0] in_bits,

    // parity of the group and the state after it
    output logic                 out_valid,
    output logic [ENC_LANES-1:0] out_parity,
    output logic [  STATE_W-1:0] state
);

  // ===========================================================================
  // Zero-state response
  // ===========================================================================
  logic [ENC_LANES-1:0] zero_state;
  logic [ENC_LANES-1:0] zero_state_q;
  logic                 valid_q;
  logic                 first_q;
  logic                 half_q;

  always_comb begin
    for (int k = 0; k < ENC_LANES; k++) begin
      zero_state[k] = 1'b0;
      for (int j = 0; j <= k; j++) begin
        zero_state[k] = zero_state[k] ^ (in_bits[j] & impulse[k-j]);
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
      half_q       <= in_half;
    end
  end

  // ===========================================================================
  // State loop and parity
  // ===========================================================================
  logic [  STATE_W-1:0] start_state;
  logic [ENC_LANES+2:0] feedback;
  logic [ENC_LANES-1:0] parity;

  assign start_state = first_q ? '0 : state;

  // feedback[k + 3] is a_k, and the three bits below are the start state
  always_comb begin
    feedback[2:0] = {start_state[0], start_state[1], start_state[2]};
    for (int k = 0; k < ENC_LANES; k++) begin
      feedback[k+3] = zero_state_q[k] ^ (^(state_rows[k] & start_state));
    end
    for (int k = 0; k < ENC_LANES; k++) begin
      parity[k] = (poly_ff[0] & feedback[k+3]) ^ (poly_ff[1] & feedback[k+2])
                ^ (poly_ff[2] & feedback[k+1]) ^ (poly_ff[3] & feedback[k]);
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
      state      <= half_q ? {feedback[8], feedback[9], feedback[10]}
                           : {feedback[16], feedback[17], feedback[18]};
    end
  end

endmodule
