// =============================================================================
// ptd_array_fetch.sv : channel row fetch for all engines
// =============================================================================

module ptd_array_fetch
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Half-iteration
    input logic                      start,
    input logic                      stop,
    input logic                      first_half,
    input logic                      constituent,
    input logic    [WIN_COUNT_W-1:0] windows,
    input subwin_t                   subwins,

    // Consumption leaves a row slot
    input logic leave,
    input logic leave_slot,

    // Channel store requests, same row in every bank
    output logic [CH_BANKS-1:0]               re,
    output logic [CH_BANKS-1:0][CH_ROW_W-1:0] row,

    // Data landing one cycle after the request
    output logic               land,
    output logic               land_slot,
    output logic               land_parity,
    output logic [CHUNK_W-1:0] land_chunk,

    output logic [1:0] slot_ready,
    output logic [1:0] slot_ready_next
);

  logic                    running;
  subwin_t                 fetch_row;
  logic                    fetch_second;
  logic      [        1:0] slot_full;
  logic                    issue_first;
  logic                    issue;
  logic                    issue_last;
  ch_field_e               field;
  ch_field_e               parity_field;
  logic      [CHUNK_W-1:0] chunk;
  logic                    land_last;

  // ===========================================================================
  // Request
  // ===========================================================================
  // The first half-iteration reads the systematic row, then the parity row of
  // the same sub-window, from one bank in two cycles
  assign parity_field = constituent ? FIELD_P2 : FIELD_P1;
  assign issue_first = running && !fetch_second && (fetch_row < subwins) &&
      !slot_full[fetch_row[0]];
  assign issue = issue_first || fetch_second;
  assign issue_last = fetch_second || (issue_first && !first_half);
  assign field = (first_half && !fetch_second) ? FIELD_SYS : parity_field;
  assign chunk = chunk_of(fetch_row);

  for (genvar b = 0; b < CH_BANKS; b++) begin : g_bank
    assign re[b]  = issue && ((CHUNK_W'(b) & chunk_mask(windows)) == chunk);
    assign row[b] = ch_row_of(field, fetch_row);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running      <= 1'b0;
      fetch_row    <= '0;
      fetch_second <= 1'b0;
      slot_full    <= '0;
    end else if (stop) begin
      running      <= 1'b0;
      fetch_second <= 1'b0;
      slot_full    <= '0;
    end else if (start) begin
      running      <= 1'b1;
      fetch_row    <= '0;
      fetch_second <= 1'b0;
      slot_full    <= '0;
    end else begin
      if (leave) slot_full[leave_slot] <= 1'b0;
      if (issue_first) slot_full[fetch_row[0]] <= 1'b1;
      if (issue_first && first_half) begin
        fetch_second <= 1'b1;
      end else if (issue) begin
        fetch_second <= 1'b0;
        fetch_row    <= fetch_row + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Landing
  // ===========================================================================
  // The next value is an output, so the array can decide its enable a cycle
  // ahead
  always_comb begin
    slot_ready_next = slot_ready;
    if (stop || start) begin
      slot_ready_next = '0;
    end else begin
      if (leave) slot_ready_next[leave_slot] = 1'b0;
      if (land && land_last) slot_ready_next[land_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land       <= 1'b0;
      land_last  <= 1'b0;
      slot_ready <= '0;
    end else begin
      land       <= issue && !stop;
      land_last  <= issue_last && !stop;
      slot_ready <= slot_ready_next;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      land_slot   <= fetch_row[0];
      land_parity <= (field != FIELD_SYS);
      land_chunk  <= chunk;
    end
  end

endmodule
