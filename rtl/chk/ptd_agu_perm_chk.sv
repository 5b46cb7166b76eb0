// =============================================================================
// ptd_agu_perm_chk.sv : each half-iteration address appears exactly once
// =============================================================================

module ptd_agu_perm_chk
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      job_switch,
    input logic                      half_start,
    input k_t                        act_k,
    input logic                      addr_valid,
    input logic                      addr_ready,
    input logic [LANES-1:0]          addr_lane_en,
    input logic [LANES-1:0][K_W-1:0] addr_addr,
    input logic                      addr_last
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Addresses of the open half-iteration
  // ===========================================================================
  logic        [K_MAX-1:0] seen;
  logic        [K_MAX-1:0] beat_mask;
  logic        [K_MAX-1:0] all_of_k;
  logic                    beat_repeat;
  logic                    stream_open;
  int unsigned             halves_checked;

  always_comb begin
    beat_mask   = '0;
    beat_repeat = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (addr_lane_en[lane] && addr_addr[lane] < k_t'(K_MAX)) begin
        if (beat_mask[addr_addr[lane]]) beat_repeat = 1'b1;
        beat_mask[addr_addr[lane]] = 1'b1;
      end
    end
    for (int a = 0; a < K_MAX; a++) all_of_k[a] = a < int'(act_k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_switch || half_start) begin
      seen        <= '0;
      stream_open <= !rst_n || job_switch ? 1'b0 : 1'b1;
    end else if (addr_valid && addr_ready) begin
      seen <= addr_last ? '0 : seen | beat_mask;
      if (addr_last) stream_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) halves_checked <= 0;
    else if (addr_valid && addr_ready && addr_last) halves_checked <= halves_checked + 1;
  end

  // ===========================================================================
  // Permutation
  // ===========================================================================
  a_lane_repeat :
  assert property (addr_valid |-> !beat_repeat)
  else $error("FAIL: one address on two lanes of a beat");

  a_address_repeat :
  assert property (addr_valid && stream_open |-> (seen & beat_mask) == '0)
  else $error("FAIL: address repeated within a half-iteration");

  a_address_missing :
  assert property (addr_valid && addr_ready && addr_last && stream_open |->
      (seen | beat_mask) == all_of_k)
  else $error("FAIL: half-iteration ended without every address below K");

  final $display("ptd_agu_perm_chk: %0d half-iterations checked", halves_checked);

endmodule

bind ptd_agu ptd_agu_perm_chk u_perm_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_switch  (half.job_switch),
    .half_start  (half.half_start),
    .act_k       (act_k),
    .addr_valid  (addr.valid),
    .addr_ready  (addr.ready),
    .addr_lane_en(addr.lane_en),
    .addr_addr   (addr.addr),
    .addr_last   (addr.last)
);
