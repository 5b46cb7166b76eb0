// =============================================================================
// ptd_enc_prep.sv : QPP lane start values for the encoder
// =============================================================================

// Two stages overlap, so a job's lanes are computed while the next job's
// products are doubled. Finished set-ups wait in a queue in job order.
module ptd_enc_prep
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job to prepare
    input  logic in_valid,
    output logic in_ready,
    input  k_t   k,
    input  k_t   f1,
    input  k_t   f2,

    // oldest prepared job: pi(i) and pi(i + 16) - pi(i) for lane i, and the
    // step of the latter
    output logic                 out_valid,
    input  logic                 out_pop,
    output k_t   [ENC_LANES-1:0] pi_start,
    output k_t   [ENC_LANES-1:0] step_start,
    output k_t                   step_delta
);

  localparam int unsigned DOUBLINGS = 9;
  localparam int unsigned DOUBLE_W = $clog2(DOUBLINGS);
  localparam int unsigned LANE_W = $clog2(ENC_LANES);
  localparam int unsigned DEPTH = PREP_DEPTH;
  localparam int unsigned QUEUE_W = $clog2(DEPTH);

  function automatic k_t mod_add(input k_t a, input k_t b, input k_t modulus);
    logic [K_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? k_t'(sum - {1'b0, modulus}) : k_t'(sum);
  endfunction

  // ===========================================================================
  // Products by doubling
  // ===========================================================================
  logic                power_busy;
  logic                power_held;
  logic [DOUBLE_W-1:0] power_step;
  logic                power_take;
  logic                lanes_take;

  k_t                  modulus;
  k_t                  f1_power;
  k_t                  f2_power;
  k_t                  f1_plain;
  k_t                  f2_plain;
  k_t                  f2_times2;
  k_t                  f2_times32;
  k_t                  f2_times256;

  assign in_ready   = !power_busy && (!power_held || lanes_take);
  assign power_take = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_busy <= 1'b0;
      power_held <= 1'b0;
      power_step <= '0;
    end else begin
      if (lanes_take) power_held <= 1'b0;
      if (power_take) begin
        power_busy <= 1'b1;
        power_step <= '0;
      end else if (power_busy) begin
        power_step <= power_step + 1'b1;
        if (power_step == DOUBLE_W'(DOUBLINGS - 1)) begin
          power_busy <= 1'b0;
          power_held <= 1'b1;
        end
      end
    end
  end

  // After the doublings f1_power is 16 f1 and f2_power is 512 f2, mod K
  always_ff @(posedge clk) begin
    if (power_take) begin
      modulus  <= k;
      f1_power <= f1;
      f2_power <= f2;
      f1_plain <= f1;
      f2_plain <= f2;
    end else if (power_busy) begin
      if (power_step < DOUBLE_W'(4)) f1_power <= mod_add(f1_power, f1_power, modulus);
      f2_power <= mod_add(f2_power, f2_power, modulus);
      if (power_step == DOUBLE_W'(0)) f2_times2 <= mod_add(f2_power, f2_power, modulus);
      if (power_step == DOUBLE_W'(4)) f2_times32 <= mod_add(f2_power, f2_power, modulus);
      if (power_step == DOUBLE_W'(7)) f2_times256 <= mod_add(f2_power, f2_power, modulus);
    end
  end

  // ===========================================================================
  // Lane start values
  // ===========================================================================
  logic                              lane_busy;
  logic                              lane_last;
  logic [ LANE_W-1:0]                lane;
  logic [QUEUE_W-1:0]                fill_ptr;
  logic [QUEUE_W-1:0]                read_ptr;
  logic [  QUEUE_W:0]                count;
  logic [  QUEUE_W:0]                reserved;

  k_t                                lane_modulus;
  k_t                                lane_twice;
  k_t                                lane_step32;
  k_t                                lane_delta;
  k_t                                pi_value;
  k_t                                gap_value;
  k_t                                step_value;

  k_t   [  DEPTH-1:0][ENC_LANES-1:0] entry_pi;
  k_t   [  DEPTH-1:0][ENC_LANES-1:0] entry_step;
  k_t   [  DEPTH-1:0]                entry_delta;

  // A queue entry is taken when its lanes start
  assign lane_last  = lane_busy && lane == LANE_W'(ENC_LANES - 1);
  assign reserved   = count + (QUEUE_W + 1)'(lane_busy);
  assign lanes_take = power_held && (!lane_busy || lane_last) && reserved < (QUEUE_W + 1)'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_busy <= 1'b0;
      lane      <= '0;
      fill_ptr  <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (lane_busy) lane <= lane + 1'b1;
      if (lane_last) begin
        lane_busy <= 1'b0;
        fill_ptr  <= fill_ptr + 1'b1;
      end
      if (lanes_take) begin
        lane_busy <= 1'b1;
        lane      <= '0;
      end
      if (out_pop) read_ptr <= read_ptr + 1'b1;
      count <= count + (QUEUE_W + 1)'(lane_last) - (QUEUE_W + 1)'(out_pop);
    end
  end

  // pi(i + 1) = pi(i) + f1 + f2 (2i + 1) and h(i) = 16 f1 + 256 f2 + 32 f2 i
  always_ff @(posedge clk) begin
    if (lanes_take) begin
      lane_modulus <= modulus;
      lane_twice   <= f2_times2;
      lane_step32  <= f2_times32;
      lane_delta   <= f2_power;
      pi_value     <= '0;
      gap_value    <= mod_add(f1_plain, f2_plain, modulus);
      step_value   <= mod_add(f1_power, f2_times256, modulus);
    end else if (lane_busy) begin
      pi_value   <= mod_add(pi_value, gap_value, lane_modulus);
      gap_value  <= mod_add(gap_value, lane_twice, lane_modulus);
      step_value <= mod_add(step_value, lane_step32, lane_modulus);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_busy) begin
      entry_pi[fill_ptr][lane]   <= pi_value;
      entry_step[fill_ptr][lane] <= step_value;
      entry_delta[fill_ptr]      <= lane_delta;
    end
  end

  // ===========================================================================
  // Oldest set-up
  // ===========================================================================
  assign out_valid  = count != '0;
  assign pi_start   = entry_pi[read_ptr];
  assign step_start = entry_step[read_ptr];
  assign step_delta = entry_delta[read_ptr];

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (DEPTH < 2 || !is_pow2(DEPTH)) begin : g_depth_check
    $error("PREP_DEPTH must be a power of two, at least 2");
  end

endmodule
