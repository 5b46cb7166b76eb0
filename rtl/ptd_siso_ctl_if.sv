// =============================================================================
// ptd_siso_ctl_if.sv : iteration control to SISO array
// =============================================================================

// The job fields describe the next job and are sampled at half.job_switch.
// half.half_start may only be pulsed while ready is high, and scale holds for
// the whole half-iteration. done pulses once the last write has landed, and
// flips then holds until the next start. abandon drops the writes not yet
// taken and ends the half-iteration with done.
interface ptd_siso_ctl_if;
  import ptd_pkg::*;
  import ptd_array_pkg::*;

  // Next job
  logic    [WIN_COUNT_W-1:0] windows;
  logic    [            1:0] memory;
  logic    [     POLY_W-1:0] poly_fb;
  logic    [     POLY_W-1:0] poly_ff;
  logic    [            1:0] dec_shift;
  logic                      ch_half;
  k_t                        steps;
  subwin_t                   subwins;
  logic    [ PAIR_CNT_W-1:0] pairs;

  // Half-iteration control
  logic    [    SCALE_W-1:0] scale;
  logic                      abandon;
  logic                      release_half;

  // Array status
  logic                      ready;
  logic                      done;
  logic    [    FLIPS_W-1:0] flips;

  modport ctrl(
      output windows,
      output memory,
      output poly_fb,
      output poly_ff,
      output dec_shift,
      output ch_half,
      output steps,
      output subwins,
      output pairs,
      output scale,
      output abandon,
      output release_half,
      input ready,
      input done,
      input flips
  );
  modport array(
      input windows,
      input memory,
      input poly_fb,
      input poly_ff,
      input dec_shift,
      input ch_half,
      input steps,
      input subwins,
      input pairs,
      input scale,
      input abandon,
      input release_half,
      output ready,
      output done,
      output flips
  );
  modport mon(
      input windows,
      input memory,
      input poly_fb,
      input poly_ff,
      input dec_shift,
      input ch_half,
      input steps,
      input subwins,
      input pairs,
      input scale,
      input abandon,
      input release_half,
      input ready,
      input done,
      input flips
  );
endinterface
