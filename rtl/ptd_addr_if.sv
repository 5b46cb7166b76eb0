// =============================================================================
// ptd_addr_if.sv : interleaver addresses for one beat of lanes
// =============================================================================

interface ptd_addr_if;
  import ptd_pkg::*;

  logic                       valid;
  logic                       ready;
  logic [LANES-1:0]           lane_en;
  logic [LANES-1:0][K_W-1:0]  addr;
  logic                       last;

  modport src(
      output valid,
      output lane_en,
      output addr,
      output last,
      input ready);
  modport dst(
      input valid,
      input lane_en,
      input addr,
      input last,
      output ready);
endinterface
