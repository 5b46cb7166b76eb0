// =============================================================================
// ptd_ext_wr_if.sv : extrinsic write-back and output buffers
// =============================================================================

// Lanes write independently. ready is common to all lanes; idle is high when
// no accepted write is still queued.
interface ptd_ext_wr_if;
  import ptd_pkg::*;

  logic       [LANES-1:0]             valid;
  logic                               ready;
  logic       [LANES-1:0][   K_W-1:0] addr;
  ext_entry_t [LANES-1:0]             entry;
  logic       [LANES-1:0][SOFT_W-1:0] soft_llr;
  logic                               idle;

  modport src(output valid, output addr, output entry, output soft_llr, input ready, input idle);
  modport dst(input valid, input addr, input entry, input soft_llr, output ready, output idle);
endinterface
