// =============================================================================
// ptd_derm_walk.sv : circular-buffer walk in row-sized chunks
// =============================================================================

module ptd_derm_walk
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control
    input  logic start,
    input  logic load_mode,
    input  logic abort,
    input  logic r_done,
    output logic active,

    // job geometry
    input logic [WIN_COUNT_W-1:0] windows,
    input logic [   SUBWIN_W-1:0] subwins,
    input logic [      LEN_W-1:0] last_steps,
    input logic [    TWO_M_W-1:0] two_m,
    input logic [    PHASE_W-1:0] period_ext,
    input logic [     UNIT_W-1:0] unit_count,
    input ncb_t                   k0,

    // start unit
    input region_e                start_region,
    input logic    [ENGINE_W-1:0] start_window,
    input logic    [SUBWIN_W-1:0] start_subwin,
    input ncb_t                   start_pos,
    input logic    [ PHASE_W-1:0] start_phase,

    // chunk stream
    output logic   valid,
    input  logic   advance,
    output chunk_t chunk
);

  region_e region_q;
  logic [ENGINE_W-1:0] window_q;
  logic [SUBWIN_W-1:0] subwin_q;
  logic upper_q;
  ncb_t pos_q;
  logic [PHASE_W-1:0] phase_q;
  logic [UNIT_W-1:0] units_q;
  logic first_pass_q;
  logic first_unit_q;
  logic load_mode_q;
  logic active_q;

  // ===========================================================================
  // Chunk decode
  // ===========================================================================
  logic last_subwin;
  logic last_window;
  logic [LEN_W-1:0] steps;
  logic [LEN_W-1:0] len;
  logic unit_last;
  logic [NCB_W:0] ahead;
  logic [LEN_W-1:0] skip;
  logic stop_now;

  assign last_subwin = (subwin_q == subwins - SUBWIN_W'(1));
  assign last_window = ({1'b0, window_q} == windows - WIN_COUNT_W'(1));
  assign steps = last_subwin ? last_steps : LEN_W'(ROW_LANES);

  always_comb begin
    len       = steps;
    unit_last = 1'b1;
    unique case (region_q)
      REGION_SYS: len = steps;
      REGION_PAR: begin
        if (upper_q) begin
          len = LEN_W'({steps, 1'b0} - (ROW_LANES));
        end else if (steps > LEN_W'(HALF_ROW)) begin
          len       = LEN_W'(ROW_LANES);
          unit_last = 1'b0;
        end else begin
          len = LEN_W'({steps, 1'b0});
        end
      end
      default:    len = LEN_W'(two_m);
    endcase
  end

  // Positions before K0 wait for the end of the first pass
  assign ahead = {1'b0, k0} - {1'b0, pos_q};
  always_comb begin
    skip = '0;
    if (first_unit_q && !ahead[NCB_W]) begin
      skip = (ahead > (NCB_W + 1)'(ROW_LANES)) ? LEN_W'(ROW_LANES) : LEN_W'(ahead);
    end
  end

  assign stop_now = load_mode_q && !first_pass_q && !upper_q && r_done;
  assign valid    = active_q && !stop_now;
  assign active   = active_q;

  always_comb begin
    chunk            = '0;
    chunk.region     = region_q;
    chunk.len        = len;
    chunk.skip       = skip;
    chunk.phase      = phase_q;
    chunk.upper      = upper_q;
    chunk.unit_last  = unit_last;
    chunk.first_pass = first_pass_q;
    chunk.bank       = ch_bank_of(window_q, windows, subwin_q);
    chunk.slot       = SLOT_W'(ch_row_of(FIELD_SYS, subwin_q));
  end

  // ===========================================================================
  // Next chunk
  // ===========================================================================
  logic step;
  logic [PHASE_W:0] phase_sum;
  logic [UNIT_W-1:0] units_next;

  assign step       = valid && advance;
  assign phase_sum  = {1'b0, phase_q} + (PHASE_W + 1)'(len);
  assign units_next = units_q + UNIT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      region_q     <= REGION_SYS;
      window_q     <= '0;
      subwin_q     <= '0;
      upper_q      <= 1'b0;
      pos_q        <= '0;
      phase_q      <= '0;
      units_q      <= '0;
      first_pass_q <= 1'b0;
      first_unit_q <= 1'b0;
      load_mode_q  <= 1'b0;
    end else if (start) begin
      active_q     <= 1'b1;
      region_q     <= start_region;
      window_q     <= start_window;
      subwin_q     <= start_subwin;
      upper_q      <= 1'b0;
      pos_q        <= start_pos;
      phase_q      <= start_phase;
      units_q      <= '0;
      first_pass_q <= 1'b1;
      first_unit_q <= load_mode;
      load_mode_q  <= load_mode;
    end else if (abort || (active_q && stop_now)) begin
      active_q <= 1'b0;
    end else if (step) begin
      // position and puncture phase
      pos_q <= (region_q == REGION_TPAR) ? '0 : pos_q + NCB_W'(len);
      if (region_q == REGION_TSYS) begin
        phase_q <= '0;
      end else if (region_q != REGION_SYS) begin
        phase_q <= (phase_sum >= {1'b0, period_ext}) ? PHASE_W'(phase_sum - {1'b0, period_ext}) :
            PHASE_W'(phase_sum);
      end

      // unit order
      if (!unit_last) begin
        upper_q <= 1'b1;
      end else begin
        upper_q      <= 1'b0;
        first_unit_q <= 1'b0;
        units_q      <= units_next;
        if (units_next == unit_count) begin
          first_pass_q <= 1'b0;
          if (!load_mode_q) begin
            active_q <= 1'b0;
          end
        end
        unique case (region_q)
          REGION_SYS, REGION_PAR: begin
            if (!last_subwin) begin
              subwin_q <= subwin_q + SUBWIN_W'(1);
            end else begin
              subwin_q <= '0;
              if (!last_window) begin
                window_q <= window_q + ENGINE_W'(1);
              end else begin
                window_q <= '0;
                region_q <= (region_q == REGION_SYS) ? REGION_TSYS : REGION_TPAR;
              end
            end
          end
          REGION_TSYS: begin
            region_q <= REGION_PAR;
            window_q <= '0;
            subwin_q <= '0;
          end
          default: begin
            region_q <= REGION_SYS;
            window_q <= '0;
            subwin_q <= '0;
          end
        endcase
      end
    end
  end

endmodule
