// =============================================================================
// ptd_soft_rd_if.sv : soft-output stream in natural order
// =============================================================================

// start requests the K soft values of one set; they return 32 per beat,
// value k in byte k mod 32, and the last beat is flagged.
interface ptd_soft_rd_if;
  import ptd_pkg::*;

  logic  start;
  logic  set;
  logic  busy;
  logic  valid;
  logic  ready;
  beat_t data;
  logic  last;

  modport reader(
      output start,
      output set,
      input busy,
      input valid,
      input data,
      input last,
      output ready
  );
  modport store(
      input start,
      input set,
      output busy,
      output valid,
      output data,
      output last,
      input ready
  );
endinterface
