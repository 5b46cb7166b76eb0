// =============================================================================
// ptd_enc_prep.sv : QPP lane start values for the encoder
// =============================================================================

module ptd_enc_prep
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic start,
    input  k_t   k,
    input  k_t   f1,
    input  k_t   f2,
    output logic done,

    // pi(i) and pi(i + 16) - pi(i) for lane i, and the step of the latter
    output k_t [ENC_LANES-1:0] pi_start,
    output k_t [ENC_LANES-1:0] step_start,
    output k_t                 step_delta
);

  localparam int unsigned DOUBLINGS = 9;
  localparam int unsigned CYCLE_W = $clog2(ENC_LANES + 1);

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_DOUBLE,
    PREP_SEED,
    PREP_LANES
  } prep_state_e;

  function automatic k_t mod_add(input k_t a, input k_t b, input k_t modulus);
    logic [K_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? k_t'(sum - {1'b0, modulus}) : k_t'(sum);
  endfunction

  prep_state_e               state;
  logic        [CYCLE_W-1:0] cycle;
  k_t                        modulus;
  k_t                        f1_power;
  k_t                        f2_power;
  k_t                        f1_plain;
  k_t                        f2_plain;
  k_t                        f2_times2;
  k_t                        f2_times32;
  k_t                        f2_times256;
  k_t                        pi_value;
  k_t                        gap_value;
  k_t                        step_value;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PREP_IDLE;
      cycle <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        PREP_IDLE: begin
          if (start) begin
            state <= PREP_DOUBLE;
            cycle <= '0;
          end
        end
        PREP_DOUBLE: begin
          cycle <= cycle + 1'b1;
          if (cycle == CYCLE_W'(DOUBLINGS - 1)) state <= PREP_SEED;
        end
        PREP_SEED: begin
          state <= PREP_LANES;
          cycle <= '0;
        end
        PREP_LANES: begin
          cycle <= cycle + 1'b1;
          if (cycle == CYCLE_W'(ENC_LANES - 1)) begin
            state <= PREP_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= PREP_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Products by doubling
  // ===========================================================================
  // After the doublings f1_power is 16 f1 and f2_power is 512 f2, mod K
  always_ff @(posedge clk) begin
    if (state == PREP_IDLE && start) begin
      modulus  <= k;
      f1_power <= f1;
      f2_power <= f2;
      f1_plain <= f1;
      f2_plain <= f2;
    end else if (state == PREP_DOUBLE) begin
      if (cycle < CYCLE_W'(4)) f1_power <= mod_add(f1_power, f1_power, modulus);
      f2_power <= mod_add(f2_power, f2_power, modulus);
      if (cycle == CYCLE_W'(0)) f2_times2 <= mod_add(f2_power, f2_power, modulus);
      if (cycle == CYCLE_W'(4)) f2_times32 <= mod_add(f2_power, f2_power, modulus);
      if (cycle == CYCLE_W'(7)) f2_times256 <= mod_add(f2_power, f2_power, modulus);
    end
  end

  assign step_delta = f2_power;

  // ===========================================================================
  // Lane start values
  // ===========================================================================
  // pi(i + 1) = pi(i) + f1 + f2 (2i + 1) and h(i) = 16 f1 + 256 f2 + 32 f2 i
  always_ff @(posedge clk) begin
    if (state == PREP_SEED) begin
      pi_value   <= '0;
      gap_value  <= mod_add(f1_plain, f2_plain, modulus);
      step_value <= mod_add(f1_power, f2_times256, modulus);
    end else if (state == PREP_LANES) begin
      pi_start[cycle[CYCLE_W-2:0]] <= pi_value;
      step_start[cycle[CYCLE_W-2:0]] <= step_value;
      pi_value <= mod_add(pi_value, gap_value, modulus);
      gap_value <= mod_add(gap_value, f2_times2, modulus);
      step_value <= mod_add(step_value, f2_times32, modulus);
    end
  end

endmodule
