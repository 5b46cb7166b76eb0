// =============================================================================
// ptd_array_tail.sv : block-end backward metrics from the tail
// =============================================================================

module ptd_array_tail
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic       [          1:0]               memory,
    input  logic       [   POLY_W-1:1]               fb_taps,
    input  logic       [   POLY_W-1:1]               ff_taps,
    input  logic       [          1:0]               dec_shift,
    input  logic       [TAIL_LLRS-1:0][LLR_IN_W-1:0] tail,
    output logic                                     valid,
    output state_vec_t [          1:0]               beta
);

  localparam int unsigned CONSTITUENTS = 2;
  localparam int unsigned ACC_W = METRIC_W + 2;

  typedef logic signed [ACC_W-1:0] acc_t;

  llr_ch_t [CONSTITUENTS-1:0][MEM_MAX-1:0] tail_sys;
  llr_ch_t [CONSTITUENTS-1:0][MEM_MAX-1:0] tail_par;
  acc_t    [CONSTITUENTS-1:0][ STATES-1:0] acc;
  logic    [             1:0]              step;
  logic                                    running;
  logic                                    finish;

  // Steps run from m - 1 down to 0, so a count of 3 never occurs
  function automatic llr_ch_t at_step(input llr_ch_t [MEM_MAX-1:0] values, input logic [1:0] count);
    unique case (count)
      2'd0:    return values[0];
      2'd1:    return values[1];
      default: return values[2];
    endcase
  endfunction

  // ===========================================================================
  // Tail LLRs
  // ===========================================================================
  // Bytes are Lt1, Lt2, then Lq1 and Lq2 interlaced, so offsets depend on m
  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < MEM_MAX; i++) begin
        tail_sys[0][i] <= channel_llr(tail[i], dec_shift);
        if (memory == 2'd3) begin
          tail_sys[1][i] <= channel_llr(tail[3+i], dec_shift);
          tail_par[0][i] <= channel_llr(tail[6+2*i], dec_shift);
          tail_par[1][i] <= channel_llr(tail[7+2*i], dec_shift);
        end else begin
          tail_sys[1][i] <= channel_llr(tail[2+i], dec_shift);
          tail_par[0][i] <= channel_llr(tail[4+2*i], dec_shift);
          tail_par[1][i] <= channel_llr(tail[5+2*i], dec_shift);
        end
      end
    end
  end

  // ===========================================================================
  // Recursion from step m - 1 down to 0
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      finish  <= 1'b0;
      step    <= '0;
    end else begin
      finish <= running && (step == 2'd0);
      if (start) begin
        running <= 1'b1;
        step    <= (memory == 2'd3) ? 2'd2 : 2'd1;
      end else if (running) begin
        running <= (step != 2'd0);
        step    <= step - 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONSTITUENTS; c++) begin
      for (int s = 0; s < STATES; s++) begin
        logic       r1;
        logic       r2;
        logic       r3;
        logic       input_bit;
        logic       parity_bit;
        acc_t       branch;
        logic [2:0] next_state;

        r1         = s[0];
        r2         = s[1];
        r3         = s[2];
        input_bit  = (fb_taps[1] & r1) ^ (fb_taps[2] & r2) ^ (fb_taps[3] & r3);
        parity_bit = (ff_taps[1] & r1) ^ (ff_taps[2] & r2) ^ (ff_taps[3] & r3);
        next_state = {r2, r1, 1'b0};
        branch     = '0;
        if (!input_bit) branch = branch + acc_t'(at_step(tail_sys[c], step));
        if (!parity_bit) branch = branch + acc_t'(at_step(tail_par[c], step));

        // Memory 3 ends in state 0, memory 2 in any state with r1 = r2 = 0
        if (start) begin
          if ((memory == 2'd3) ? (s == 0) : (s[1:0] == 2'b00)) acc[c][s] <= '0;
          else acc[c][s] <= acc_t'(START_LOW);
        end else if (running) begin
          acc[c][s] <= acc[c][next_state] + branch;
        end
      end
    end
  end

  // ===========================================================================
  // Result, state 0 at zero
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
    end else if (start) begin
      valid <= 1'b0;
    end else if (finish) begin
      valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      for (int c = 0; c < CONSTITUENTS; c++) begin
        for (int s = 0; s < STATES; s++) begin
          beta[c][s] <= metric_t'(acc[c][s] - acc[c][0]);
        end
      end
    end
  end

endmodule
