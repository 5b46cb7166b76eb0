// =============================================================================
// ptd_derm_setup.sv : per-job walk geometry and puncture pattern
// =============================================================================

module ptd_derm_setup
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job fields, sampled on start
    input logic                   start,
    input k_t                     k,
    input logic [WIN_COUNT_W-1:0] windows,
    input logic [            1:0] memory,
    input ncb_t                   k0,
    input logic [     MASK_W-1:0] punct_mask,
    input logic [   PERIOD_W-1:0] punct_period,

    // results, held until the next start
    output logic                      done,
    output logic                      pos_done,
    output logic    [WIN_COUNT_W-1:0] windows_eff,
    output logic    [   SUBWIN_W-1:0] subwins,
    output logic    [      LEN_W-1:0] last_steps,
    output logic    [    TWO_M_W-1:0] two_m,
    output logic    [    PHASE_W-1:0] period_ext,
    output logic    [     UNIT_W-1:0] unit_count,
    output logic    [  PATTERN_W-1:0] pattern,
    output region_e                   start_region,
    output logic    [   ENGINE_W-1:0] start_window,
    output logic    [   SUBWIN_W-1:0] start_subwin,
    output ncb_t                      start_pos,
    output logic    [    PHASE_W-1:0] start_phase
);

  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned REM_BITS = NCB_W;
  localparam int unsigned REM_W = $clog2(REM_BITS + 1);
  localparam int unsigned PAT_STEP = 4;
  localparam int unsigned PAT_W = $clog2(PATTERN_W / PAT_STEP + 1);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_SPAN,
    STEP_START,
    STEP_WINDOW,
    STEP_SUBWIN,
    STEP_PHASE
  } step_e;

  // ===========================================================================
  // Sampled fields
  // ===========================================================================
  k_t k_q;
  logic [WIN_COUNT_W-1:0] windows_q;
  logic [1:0] memory_q;
  ncb_t k0_q;
  logic [MASK_W-1:0] mask_q;
  logic [PERIOD_W-1:0] period_q;

  always_ff @(posedge clk) begin
    if (start) begin
      k_q       <= k;
      windows_q <= windows;
      memory_q  <= memory;
      k0_q      <= k0;
      mask_q    <= punct_mask;
      period_q  <= punct_period;
    end
  end

  // ===========================================================================
  // Geometry steps
  // ===========================================================================
  step_e step_q;
  logic geo_busy_q;
  logic [1:0] log2m_q;
  k_t span_q;
  ncb_t par_base_q;
  ncb_t tpar_base_q;
  ncb_t kstep_q;
  logic [ENGINES-1:0][POS_W-1:0] starts_q;
  ncb_t sub_base_q;

  // Window count
  logic [WIN_COUNT_W-1:0] win_auto;
  logic [1:0] log2m;

  assign win_auto = (windows_q != '0) ? windows_q :
      ((k_q[3:0] == '0) ? WIN_COUNT_W'(8) : WIN_COUNT_W'(4));
  always_comb begin
    unique case (win_auto)
      WIN_COUNT_W'(1): log2m = 2'd0;
      WIN_COUNT_W'(2): log2m = 2'd1;
      WIN_COUNT_W'(4): log2m = 2'd2;
      default:         log2m = 2'd3;
    endcase
  end

  // Window holding K0
  logic [ENGINE_W-1:0] window_hit;
  always_comb begin
    window_hit = '0;
    for (int w = 1; w < int'(ENGINES); w++) begin
      if ((w < int'(windows_eff)) && (starts_q[w] <= POS_W'(kstep_q))) begin
        window_hit = ENGINE_W'(w);
      end
    end
  end

  ncb_t offset;
  assign offset = NCB_W'(kstep_q - NCB_W'(starts_q[start_window]));

  // Start phase in the puncture period
  logic [REM_W-1:0] rem_count_q;
  ncb_t rem_value_q;
  logic [PHASE_W:0] rem_trial;
  assign rem_trial = {start_phase, rem_value_q[NCB_W-1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geo_busy_q  <= 1'b0;
      step_q      <= STEP_IDLE;
      rem_count_q <= '0;
    end else if (start) begin
      geo_busy_q  <= 1'b1;
      step_q      <= STEP_SPAN;
      rem_count_q <= '0;
    end else if (geo_busy_q) begin
      if (step_q != STEP_PHASE) begin
        step_q <= step_e'(step_q + 1'b1);
      end else if (rem_count_q != REM_W'(REM_BITS)) begin
        rem_count_q <= rem_count_q + REM_W'(1);
      end else begin
        geo_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (geo_busy_q) begin
      unique case (step_q)
        STEP_SPAN: begin
          windows_eff <= win_auto;
          log2m_q     <= log2m;
          span_q      <= k_q >> log2m;
          two_m       <= {memory_q, 1'b0};
          par_base_q  <= NCB_W'(k_q) + NCB_W'({memory_q, 1'b0});
          tpar_base_q <= NCB_W'(3 * k_q) + NCB_W'({memory_q, 1'b0});
        end
        STEP_START: begin
          subwins <= SUBWIN_W'((span_q + k_t'(ROW_LANES - 1)) >> LANE_W);
          last_steps <= LEN_W'({1'b0, span_q[LANE_W-1:0] - LANE_W'(1)}) + LEN_W'(1);
          unit_count <= UNIT_W'({((span_q + k_t'(ROW_LANES - 1)) >> LANE_W), 1'b0} << log2m_q) +
              UNIT_W'(2);
          for (int w = 0; w < int'(ENGINES); w++) begin
            starts_q[w] <= POS_W'(w) * POS_W'(span_q);
          end
          if (k0_q < NCB_W'(k_q)) begin
            start_region <= REGION_SYS;
            kstep_q      <= k0_q;
          end else if (k0_q < par_base_q) begin
            start_region <= REGION_TSYS;
            kstep_q      <= '0;
          end else if (k0_q < tpar_base_q) begin
            start_region <= REGION_PAR;
            kstep_q      <= (k0_q - par_base_q) >> 1;
          end else begin
            start_region <= REGION_TPAR;
            kstep_q      <= '0;
          end
        end
        STEP_WINDOW: begin
          start_window <= window_hit;
        end
        STEP_SUBWIN: begin
          start_subwin <= SUBWIN_W'(offset >> LANE_W);
          sub_base_q   <= NCB_W'(starts_q[start_window]) + {offset[NCB_W-1:LANE_W], LANE_W'(0)};
        end
        STEP_PHASE: begin
          if (rem_count_q == '0) begin
            start_phase <= '0;
            unique case (start_region)
              REGION_SYS: begin
                start_pos   <= sub_base_q;
                rem_value_q <= '0;
              end
              REGION_TSYS: begin
                start_pos   <= NCB_W'(k_q);
                rem_value_q <= '0;
              end
              REGION_PAR: begin
                start_pos   <= par_base_q + {sub_base_q[NCB_W-2:0], 1'b0};
                rem_value_q <= {sub_base_q[NCB_W-2:0], 1'b0};
              end
              default: begin
                start_pos   <= tpar_base_q;
                rem_value_q <= NCB_W'({k_q, 1'b0});
              end
            endcase
          end else begin
            // restoring remainder, one bit per cycle
            start_phase <= (rem_trial >= (PHASE_W + 1)'(period_q)) ?
                PHASE_W'(rem_trial - (PHASE_W + 1)'(period_q)) : PHASE_W'(rem_trial);
            rem_value_q <= rem_value_q << 1;
          end
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Puncture pattern and extended period
  // ===========================================================================
  // The pattern repeats the mask over 96 bits. The walk keeps its phase below
  // the first multiple of the period that reaches 32, which keeps every 32-bit
  // window inside the pattern.
  logic [PAT_W-1:0] pat_index_q;
  logic [PERIOD_W-1:0] pat_phase_q;
  logic pat_busy_q;
  logic ext_busy_q;

  logic [PAT_STEP-1:0] pat_bits;
  logic [PERIOD_W-1:0] pat_next;
  always_comb begin
    pat_next = pat_phase_q;
    for (int b = 0; b < int'(PAT_STEP); b++) begin
      pat_bits[b] = mask_q[pat_next[4:0]];
      pat_next    = (pat_next + PERIOD_W'(1) == period_q) ? '0 : pat_next + PERIOD_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pat_busy_q  <= 1'b0;
      ext_busy_q  <= 1'b0;
      pat_index_q <= '0;
      pat_phase_q <= '0;
    end else if (start) begin
      pat_busy_q  <= 1'b1;
      ext_busy_q  <= 1'b1;
      pat_index_q <= '0;
      pat_phase_q <= '0;
    end else begin
      if (pat_busy_q) begin
        pat_phase_q <= pat_next;
        pat_index_q <= pat_index_q + PAT_W'(1);
        if (pat_index_q == PAT_W'(PATTERN_W / PAT_STEP - 1)) begin
          pat_busy_q <= 1'b0;
        end
      end
      if (ext_busy_q && (period_ext >= PHASE_W'(ROW_LANES))) begin
        ext_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      period_ext <= PHASE_W'(punct_period);
    end else if (ext_busy_q && (period_ext < PHASE_W'(ROW_LANES))) begin
      period_ext <= period_ext + PHASE_W'(period_q);
    end
    if (pat_busy_q) begin
      pattern[PAT_STEP*pat_index_q+:PAT_STEP] <= pat_bits;
    end
  end

  assign done = !geo_busy_q && !pat_busy_q && !ext_busy_q;

  // start_pos is final once the remainder steps begin
  assign pos_done = !geo_busy_q || (step_q == STEP_PHASE && rem_count_q != '0);

endmodule
