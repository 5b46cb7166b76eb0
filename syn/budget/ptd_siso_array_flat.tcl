# =============================================================================
# ptd_siso_array_flat.tcl : port arrivals of ptd_siso_array_flat
# =============================================================================
set chain {
  *u_engine.out_* 0.35 *u_engine.busy* 0.35 half_job_switch* 0.20
}
