// =============================================================================
// ptd_agu_prep.sv : window geometry and QPP lane start values
// =============================================================================

module ptd_agu_prep
  import ptd_pkg::*;
#(
    parameter int unsigned PAIR_W = K_W - 1
) (
    input logic clk,
    input logic rst_n,

    input  logic       start,
    input  k_t         k,
    input  logic [1:0] win_log,
    input  k_t         f1,
    input  k_t         f2,
    output logic       done,

    output logic [   PAIR_W-1:0]                win_pairs,
    output logic [EXT_BANKS-1:0][   PAIR_W-1:0] bank_start,
    output logic [  ENGINES-1:0][   PAIR_W-1:0] win_start,
    output logic [  ENGINES-1:0][EXT_ROW_W-1:0] win_row,
    output logic [    LANES-1:0][      K_W-1:0] lane_pi,
    output logic [    LANES-1:0][      K_W-1:0] lane_step,
    output k_t                                  lane_inc
);

  localparam int unsigned WIN_W = $clog2(ENGINES);
  localparam int unsigned TABLE_ROW = 8;

  function automatic k_t mod_add(input k_t a, input k_t b, input k_t modulus);
    logic [K_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? k_t'(sum - {1'b0, modulus}) : k_t'(sum);
  endfunction

  // S times a residue below M, which stays below K
  function automatic k_t times_small(input k_t value, input logic [WIN_W-1:0] factor);
    logic [K_W+1:0] product;
    product = '0;
    for (int i = 0; i < WIN_W; i++) begin
      if (factor[i]) product = product + ((K_W + 2)'(value) << i);
    end
    return k_t'(product);
  endfunction

  // ===========================================================================
  // Job constants
  // ===========================================================================
  k_t                   job_k;
  logic [          1:0] job_log;
  k_t                   job_f1;
  k_t                   job_f2;
  k_t                   win_steps;
  logic [   PAIR_W-1:0] chunk_rows;
  logic [EXT_ROW_W-1:0] win_table_rows;
  logic [    WIN_W-1:0] last_chunk;
  logic [    WIN_W-1:0] residue_mask;

  always_ff @(posedge clk) begin
    if (start) begin
      job_k   <= k;
      job_log <= win_log;
      job_f1  <= f1;
      job_f2  <= f2;
    end
  end

  assign win_steps      = job_k >> job_log;
  assign win_pairs      = win_steps[K_W-1:1];
  assign chunk_rows     = PAIR_W'((job_k + k_t'(EXT_SUBBANKS - 1)) >> 4);
  assign win_table_rows = EXT_ROW_W'((win_pairs + PAIR_W'(TABLE_ROW - 1)) >> 3);
  assign last_chunk     = WIN_W'(ENGINES - 1) >> job_log;
  assign residue_mask   = ~(WIN_W'(ENGINES - 1) << job_log);

  // ===========================================================================
  // Bank starts and window bases, one bank per cycle
  // ===========================================================================
  // Bank b = w G + c starts at min(w S/2 + c D, (w+1) S/2), so a chunk that
  // lies past the end of its window is empty.
  logic                 geo_busy;
  logic [    WIN_W-1:0] geo_bank;
  logic [    WIN_W-1:0] geo_chunk;
  logic [    WIN_W-1:0] geo_win;
  logic [   PAIR_W-1:0] geo_win_base;
  logic [   PAIR_W-1:0] geo_chunk_base;
  logic [EXT_ROW_W-1:0] geo_row_base;
  logic [     PAIR_W:0] geo_chunk_start;
  logic [     PAIR_W:0] geo_win_end;

  assign geo_chunk_start = {1'b0, geo_win_base} + {1'b0, geo_chunk_base};
  assign geo_win_end     = {1'b0, geo_win_base} + {1'b0, win_pairs};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geo_busy <= 1'b0;
    end else if (start) begin
      geo_busy <= 1'b1;
    end else if (geo_busy && geo_bank == WIN_W'(ENGINES - 1)) begin
      geo_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      geo_bank       <= '0;
      geo_chunk      <= '0;
      geo_win        <= '0;
      geo_win_base   <= '0;
      geo_chunk_base <= '0;
      geo_row_base   <= '0;
      win_start      <= '1;
      win_row        <= '0;
    end else if (geo_busy) begin
      bank_start[geo_bank] <= (geo_chunk_start < geo_win_end) ? PAIR_W'(geo_chunk_start)
                                                              : PAIR_W'(geo_win_end);
      if (geo_chunk == '0) begin
        win_start[geo_win] <= geo_win_base;
        win_row[geo_win]   <= geo_row_base;
      end
      geo_bank <= geo_bank + 1'b1;
      if (geo_chunk == last_chunk) begin
        geo_chunk      <= '0;
        geo_win        <= geo_win + 1'b1;
        geo_win_base   <= geo_win_base + win_pairs;
        geo_row_base   <= geo_row_base + win_table_rows;
        geo_chunk_base <= '0;
      end else begin
        geo_chunk      <= geo_chunk + 1'b1;
        geo_chunk_base <= geo_chunk_base + chunk_rows;
      end
    end
  end

  // ===========================================================================
  // Modular constants
  // ===========================================================================
  // pi(wS) = S ((f1 w + f2 w^2 S) mod M) because K = M S, and the other lane
  // start values follow from it with the constants below, so no product of
  // two large numbers is needed.
  logic [1:0] const_step;
  k_t         sum_f1_f2;
  k_t         twice_f1;
  k_t         twice_f2;
  k_t         four_f2;
  k_t         step_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      const_step <= '0;
    end else if (start) begin
      const_step <= 2'd1;
    end else if (const_step != '0) begin
      const_step <= const_step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    unique case (const_step)
      2'd1: begin
        sum_f1_f2 <= mod_add(job_f1, job_f2, job_k);
        twice_f1  <= mod_add(job_f1, job_f1, job_k);
        twice_f2  <= mod_add(job_f2, job_f2, job_k);
      end
      2'd2: begin
        four_f2 <= mod_add(twice_f2, twice_f2, job_k);
      end
      2'd3: begin
        lane_inc  <= mod_add(four_f2, four_f2, job_k);
        step_base <= mod_add(twice_f1, four_f2, job_k);
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Lane start values, one window every three cycles
  // ===========================================================================
  typedef enum logic [1:0] {
    LANE_IDLE,
    LANE_SCALE,
    LANE_EVEN,
    LANE_ODD
  } lane_phase_e;

  lane_phase_e             lane_phase;
  logic        [WIN_W-1:0] lane_win;
  logic        [WIN_W-1:0] residue_pi;
  logic        [WIN_W-1:0] residue_odd;
  logic        [WIN_W-1:0] residue_step;
  k_t                      scaled_pi;
  k_t                      scaled_odd;
  k_t                      scaled_step;
  k_t                      even_step;

  always_comb begin
    logic [WIN_W-1:0] f1_low;
    logic [WIN_W-1:0] f2_low;
    logic [WIN_W-1:0] s_low;
    logic [WIN_W-1:0] square;
    f1_low       = job_f1[WIN_W-1:0];
    f2_low       = job_f2[WIN_W-1:0];
    s_low        = win_steps[WIN_W-1:0];
    square       = WIN_W'(lane_win * lane_win);
    residue_pi   = WIN_W'(f1_low * lane_win + f2_low * square * s_low) & residue_mask;
    residue_odd  = WIN_W'(residue_pi + 2 * f2_low * lane_win) & residue_mask;
    residue_step = WIN_W'(4 * f2_low * lane_win) & residue_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_phase <= LANE_IDLE;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (lane_phase)
        LANE_IDLE:  if (const_step == 2'd3) lane_phase <= LANE_SCALE;
        LANE_SCALE: lane_phase <= LANE_EVEN;
        LANE_EVEN:  lane_phase <= LANE_ODD;
        LANE_ODD: begin
          if (lane_win == WIN_W'(ENGINES - 1)) begin
            lane_phase <= LANE_IDLE;
            done       <= 1'b1;
          end else begin
            lane_phase <= LANE_SCALE;
          end
        end
        default:    lane_phase <= LANE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (lane_phase == LANE_IDLE) begin
      lane_win <= '0;
    end else if (lane_phase == LANE_ODD) begin
      lane_win <= lane_win + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    unique case (lane_phase)
      LANE_SCALE: begin
        scaled_pi   <= times_small(win_steps, residue_pi);
        scaled_odd  <= times_small(win_steps, residue_odd);
        scaled_step <= times_small(win_steps, residue_step);
      end
      LANE_EVEN: begin
        lane_pi[2*lane_win]   <= scaled_pi;
        lane_pi[2*lane_win+1] <= mod_add(scaled_odd, sum_f1_f2, job_k);
        lane_step[2*lane_win] <= mod_add(scaled_step, step_base, job_k);
        even_step             <= mod_add(scaled_step, step_base, job_k);
      end
      LANE_ODD: begin
        lane_step[2*lane_win+1] <= mod_add(even_step, four_f2, job_k);
      end
      default: ;
    endcase
  end

endmodule
