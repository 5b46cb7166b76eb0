// =============================================================================
// ptd_rm_compact.sv : gather the selected bits of a 64-position word
// =============================================================================

module ptd_rm_compact
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input cb_word_t              in_data,
    input cb_word_t              in_select,
    input logic     [SIDE_W-1:0] in_side,

    output logic                  out_valid,
    output cb_word_t              out_bits,
    output logic     [SIDE_W-1:0] out_side
);

  localparam int unsigned LEVELS = CB_OFS_W;
  localparam int unsigned LOW_LEVELS = LEVELS / 2;

  typedef logic [CB_WORD-1:0][COUNT_W-1:0] counts_t;

  // ===========================================================================
  // Unselected counts, first levels of the prefix sum
  // ===========================================================================
  counts_t               low_sum;
  counts_t               low_sum_q;
  cb_word_t              data_a;
  cb_word_t              select_a;
  logic     [SIDE_W-1:0] side_a;
  logic                  valid_a;

  always_comb begin
    for (int j = 0; j < CB_WORD; j++) begin
      low_sum[j] = COUNT_W'(!in_select[j]);
    end
    for (int level = 0; level < LOW_LEVELS; level++) begin
      for (int j = CB_WORD - 1; j >= (1 << level); j--) begin
        low_sum[j] = low_sum[j] + low_sum[j-(1<<level)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
    end else begin
      valid_a <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_sum_q <= low_sum;
      data_a    <= in_data;
      select_a  <= in_select;
      side_a    <= in_side;
    end
  end

  // ===========================================================================
  // Remaining levels and the shift of each bit
  // ===========================================================================
  counts_t                            full_sum;
  logic     [CB_WORD-1:0][LEVELS-1:0] shift;
  logic     [CB_WORD-1:0][LEVELS-1:0] shift_b;
  cb_word_t                           data_b;
  cb_word_t                           select_b;
  logic     [ SIDE_W-1:0]             side_b;
  logic                               valid_b;

  always_comb begin
    full_sum = low_sum_q;
    for (int level = LOW_LEVELS; level < LEVELS; level++) begin
      for (int j = CB_WORD - 1; j >= (1 << level); j--) begin
        full_sum[j] = full_sum[j] + full_sum[j-(1<<level)];
      end
    end
    shift[0] = '0;
    for (int j = 1; j < CB_WORD; j++) begin
      shift[j] = full_sum[j-1][LEVELS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= valid_a;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a) begin
      shift_b  <= shift;
      data_b   <= data_a;
      select_b <= select_a;
      side_b   <= side_a;
    end
  end

  // ===========================================================================
  // Shift network
  // ===========================================================================
  // Each selected bit moves down by the unselected positions below it, by bit 0
  // of that count first. No two bits meet in any step.
  cb_word_t moved;

  always_comb begin
    cb_word_t                           present;
    cb_word_t                           value;
    logic     [CB_WORD-1:0][LEVELS-1:0] distance;
    cb_word_t                           next_present;
    cb_word_t                           next_value;
    logic     [CB_WORD-1:0][LEVELS-1:0] next_distance;
    present  = select_b;
    value    = data_b & select_b;
    distance = shift_b;
    for (int level = 0; level < LEVELS; level++) begin
      for (int j = 0; j < CB_WORD; j++) begin
        next_present[j]  = 1'b0;
        next_value[j]    = 1'b0;
        next_distance[j] = '0;
        if (present[j] && !distance[j][level]) begin
          next_present[j]  = 1'b1;
          next_value[j]    = value[j];
          next_distance[j] = distance[j];
        end else if (j + (1 << level) < CB_WORD) begin
          if (present[j+(1<<level)] && distance[j+(1<<level)][level]) begin
            next_present[j]  = 1'b1;
            next_value[j]    = value[j+(1<<level)];
            next_distance[j] = distance[j+(1<<level)];
          end
        end
      end
      present  = next_present;
      value    = next_value;
      distance = next_distance;
    end
    moved = value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b) begin
      out_bits <= moved;
      out_side <= side_b;
    end
  end

endmodule
