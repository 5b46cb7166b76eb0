# =============================================================================
# ptd_iter_ctrl_flat.tcl : port arrivals of ptd_iter_ctrl_flat
# =============================================================================
set chain {
  half_job_switch* 0.20 half_half_start* 0.20 half_constituent* 0.20
  half_agu_ready* 0.35 half_job_drop* 0.65
}
