// =============================================================================
// ptd_derm_bytes.sv : packed byte FIFO with a 32-byte window
// =============================================================================

module ptd_derm_bytes
  import ptd_pkg::*;
#(
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned CAP     = SLOTS * BEAT_BYTES,
    parameter int unsigned PTR_W   = $clog2(CAP),
    parameter int unsigned COUNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // write side
    input  logic                 in_valid,
    output logic                 in_ready,
    input  beat_t                in_data,
    input  logic  [BEAT_OFS_W:0] in_bytes,

    // read side
    output beat_t                window,
    output logic  [ COUNT_W-1:0] avail,
    input  logic  [BEAT_OFS_W:0] consume
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef logic [BEAT_BYTES-1:0][7:0] slot_t;

  slot_t [SLOTS-1:0] slots_q;
  logic [PTR_W-1:0] wptr_q;
  logic [PTR_W-1:0] rptr_q;
  logic [COUNT_W-1:0] count_q;
  logic in_fire;

  assign in_ready = (count_q <= COUNT_W'(CAP - BEAT_BYTES));
  assign in_fire  = in_valid && in_ready && !flush;
  assign avail    = count_q;

  // ===========================================================================
  // Pointers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      wptr_q  <= wptr_q + (in_fire ? PTR_W'(in_bytes) : '0);
      rptr_q  <= rptr_q + PTR_W'(consume);
      count_q <= count_q + (in_fire ? COUNT_W'(in_bytes) : '0) - COUNT_W'(consume);
    end
  end

  // ===========================================================================
  // Write at the byte offset
  // ===========================================================================
  beat_t rotated;

  assign rotated = AXI_DATA_W'(({in_data, in_data} << {wptr_q[BEAT_OFS_W-1:0], 3'b000}) >>
      AXI_DATA_W);

  always_ff @(posedge clk) begin
    for (int b = 0; b < CAP; b++) begin
      if (in_fire && ((PTR_W'(b) - wptr_q) < PTR_W'(in_bytes))) begin
        slots_q[b/BEAT_BYTES][b%BEAT_BYTES] <= rotated[8*(b%BEAT_BYTES)+:8];
      end
    end
  end

  // ===========================================================================
  // Read window
  // ===========================================================================
  logic [SLOT_W-1:0] head_slot;
  logic [2*AXI_DATA_W-1:0] pair;

  assign head_slot = rptr_q[PTR_W-1:BEAT_OFS_W];
  assign pair      = {slots_q[head_slot+SLOT_W'(1)], slots_q[head_slot]};
  assign window    = AXI_DATA_W'(pair >> {rptr_q[BEAT_OFS_W-1:0], 3'b000});

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (SLOTS < 2 || !is_pow2(SLOTS)) begin : g_slots_check
    $error("SLOTS must be a power of two, at least 2");
  end
  if (CAP != SLOTS * BEAT_BYTES) begin : g_cap_check
    $error("CAP must be SLOTS beats");
  end

endmodule
