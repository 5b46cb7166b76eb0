// =============================================================================
// ptd_rm_pack.sv : pack transmitted bits into output beats
// =============================================================================

module ptd_rm_pack
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bits of one word, zero above the count
    input logic                   in_valid,
    input cb_word_t               in_bits,
    input logic     [COUNT_W-1:0] in_count,
    input logic                   in_last,

    // beats, the last one of a job zero-padded
    output logic  push,
    output beat_t push_data,
    output logic  push_last
);

  localparam int unsigned WIDE_W = AXI_DATA_W + CB_WORD;

  beat_t              held;
  logic  [FILL_W-1:0] fill;
  logic               flush;
  logic  [WIDE_W-1:0] placed;
  beat_t              joined;
  logic  [  FILL_W:0] total;
  logic               full;

  assign placed = WIDE_W'(in_bits) << fill;
  assign joined = held | placed[AXI_DATA_W-1:0];
  assign total  = {1'b0, fill} + (FILL_W + 1)'(in_count);
  assign full   = total[FILL_W];

  // A last word that overflows a beat leaves one more beat for the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill  <= '0;
      flush <= 1'b0;
      held  <= '0;
    end else if (flush) begin
      fill  <= '0;
      flush <= 1'b0;
      held  <= '0;
    end else if (in_valid) begin
      if (in_last && !(full && total[FILL_W-1:0] != '0)) begin
        fill <= '0;
        held <= '0;
      end else begin
        fill  <= total[FILL_W-1:0];
        held  <= full ? AXI_DATA_W'(placed[WIDE_W-1:AXI_DATA_W]) : joined;
        flush <= in_last;
      end
    end
  end

  always_comb begin
    push      = flush || (in_valid && (full || in_last));
    push_data = flush ? held : joined;
    push_last = flush || (in_valid && in_last && !(full && total[FILL_W-1:0] != '0));
  end

endmodule
