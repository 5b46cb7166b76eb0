// =============================================================================
// ptd_perm_blocked.sv : lanes held back by a lower lane
// =============================================================================

// A pending lane is blocked when a lower pending lane needs the same resource.
// The lowest pending lane is never blocked, so every cycle makes progress.
module ptd_perm_blocked #(
    parameter int unsigned LANE_COUNT = 16,
    parameter int unsigned KEY_W      = 4
) (
    input  logic [LANE_COUNT-1:0]            pending,
    input  logic [LANE_COUNT-1:0][KEY_W-1:0] key,
    output logic [LANE_COUNT-1:0]            blocked
);

  always_comb begin
    blocked = '0;
    for (int lane = 1; lane < LANE_COUNT; lane++) begin
      for (int lower = 0; lower < lane; lower++) begin
        if (pending[lower] && key[lower] == key[lane]) blocked[lane] = 1'b1;
      end
    end
  end

endmodule
