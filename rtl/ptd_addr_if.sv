// =============================================================================
// ptd_addr_if.sv : interleaver addresses for one beat of lanes
// =============================================================================

interface ptd_addr_if;
  import ptd_pkg::*;

  logic                          valid;
  logic                          ready;
  logic [    LANES-1:0]          lane_en;
  logic [    LANES-1:0][K_W-1:0] addr;
  logic                          last;

  // Geometry of the shadow job, sampled by the network at job_switch
  k_t                            geom_k;
  logic                          geom_table;
  logic [EXT_BANKS-1:0][K_W-2:0] geom_bank_start;

  modport src(
      output valid,
      output lane_en,
      output addr,
      output last,
      output geom_k,
      output geom_table,
      output geom_bank_start,
      input ready
  );
  modport dst(
      input valid,
      input lane_en,
      input addr,
      input last,
      input geom_k,
      input geom_table,
      input geom_bank_start,
      output ready
  );
endinterface
