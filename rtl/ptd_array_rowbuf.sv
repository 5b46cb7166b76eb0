// =============================================================================
// ptd_array_rowbuf.sv : channel row buffer of one engine
// =============================================================================

module ptd_array_rowbuf
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,

    // Row from the channel store, one field per cycle
    input logic                 land,
    input logic                 land_slot,
    input logic                 land_parity,
    input logic [          1:0] dec_shift,
    input logic [CH_DATA_W-1:0] land_data,

    // Step pair being consumed
    input  logic                        read_slot,
    input  logic    [PAIR_IN_ROW_W-1:0] read_pair,
    output llr_ch_t [              1:0] ls,
    output llr_ch_t [              1:0] lp
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned FIELDS = 2;

  llr_ch_t [SLOTS-1:0][FIELDS-1:0][CH_STEPS_ROW-1:0] rows;

  // Converted on arrival, so the engine side sees a plain 16:1 select
  always_ff @(posedge clk) begin
    if (land) begin
      for (int i = 0; i < CH_STEPS_ROW; i++) begin
        rows[land_slot][land_parity][i] <= channel_llr(land_data[i*LLR_IN_W+:LLR_IN_W], dec_shift);
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_step
    assign ls[i] = rows[read_slot][0][{read_pair, i[0]}];
    assign lp[i] = rows[read_slot][1][{read_pair, i[0]}];
  end

endmodule
