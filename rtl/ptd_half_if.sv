// =============================================================================
// ptd_half_if.sv : half-iteration control broadcast
// =============================================================================

// job_switch moves every unit from its shadow configuration to the active one.
// job_drop frees the shadow of a prepared job that failed before decoding.
// half_start begins half-iteration half_index on the active job.
interface ptd_half_if;
  import ptd_pkg::*;

  logic              job_switch;
  logic              job_drop;
  logic              half_start;
  logic [HALF_W-1:0] half_index;
  logic              constituent;
  logic              hd_set;
  logic              agu_ready;

  modport ctrl(
      output job_switch,
      output job_drop,
      output half_start,
      output half_index,
      output constituent,
      output hd_set,
      input agu_ready
  );
  modport unit(
      input job_switch,
      input half_start,
      input half_index,
      input constituent,
      input hd_set
  );
  modport agu(
      input job_switch,
      input job_drop,
      input half_start,
      input half_index,
      input constituent,
      input hd_set,
      output agu_ready
  );
endinterface
