// =============================================================================
// ptd_job_if.sv : job token hand-over between stages
// =============================================================================

interface ptd_job_if;
  import ptd_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport src(output valid, output job, input ready);
  modport dst(input valid, input job, output ready);
  modport mon(input valid, input job, input ready);
endinterface
