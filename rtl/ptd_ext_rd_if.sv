// =============================================================================
// ptd_ext_rd_if.sv : extrinsic entries in decoding order
// =============================================================================

// Each beat carries two steps of every active window: lane 2w holds step
// wS + 2t and lane 2w + 1 step wS + 2t + 1, with the address of each.
interface ptd_ext_rd_if;
  import ptd_pkg::*;

  logic                            valid;
  logic                            ready;
  logic       [LANES-1:0][K_W-1:0] addr;
  ext_entry_t [LANES-1:0]          entry;

  modport src(output valid, output addr, output entry, input ready);
  modport dst(input valid, input addr, input entry, output ready);
endinterface
