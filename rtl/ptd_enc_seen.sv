// =============================================================================
// ptd_enc_seen.sv : table values already read, repeat check
// =============================================================================

// Table value v is row v/8 of bank v mod 8, and each part holds half of the
// banks. Both input copies can grant one lane in a bank in one cycle, so a
// bank takes two marks per cycle.
module ptd_enc_seen
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // marks of one table job, cleared at its start
    input logic                                                 clear,
    input logic [IN_COPIES-1:0][SEEN_BANKS-1:0]                 mark,
    input logic [IN_COPIES-1:0][SEEN_BANKS-1:0][SEEN_ROW_W-1:0] mark_row,

    // a value was marked twice since the clear
    output logic repeated
);

  logic [SEEN_BANKS-1:0][SEEN_ROWS-1:0] seen;
  logic                                 repeat_found;

  // ===========================================================================
  // Repeat check
  // ===========================================================================
  always_comb begin
    repeat_found = 1'b0;
    for (int bank = 0; bank < SEEN_BANKS; bank++) begin
      if (mark[0][bank] && seen[bank][mark_row[0][bank]]) repeat_found = 1'b1;
      if (mark[1][bank] && seen[bank][mark_row[1][bank]]) repeat_found = 1'b1;
      if (mark[0][bank] && mark[1][bank] && mark_row[0][bank] == mark_row[1][bank]) begin
        repeat_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      repeated <= 1'b0;
    end else if (repeat_found) begin
      repeated <= 1'b1;
    end
  end

  // ===========================================================================
  // Map
  // ===========================================================================
  // The map has no reset because every job start clears it, and no mark
  // arrives before the first table job starts
  always_ff @(posedge clk) begin
    if (clear) begin
      seen <= '0;
    end else begin
      for (int copy = 0; copy < IN_COPIES; copy++) begin
        for (int bank = 0; bank < SEEN_BANKS; bank++) begin
          if (mark[copy][bank]) seen[bank][mark_row[copy][bank]] <= 1'b1;
        end
      end
    end
  end

endmodule
