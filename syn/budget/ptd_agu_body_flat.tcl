# =============================================================================
# ptd_agu_body_flat.tcl : port arrivals of ptd_agu_body_flat
# =============================================================================
set chain {
  half_job_switch* 0.20 half_half_start* 0.20 half_constituent* 0.20
  half_agu_ready* 0.35 half_job_drop* 0.65 addr_ready 0.40
  *u_table.read_en* 0.70 *u_table.read_beat* 0.40 job_out_job* 0.30
  *u_table.read_addr* 0.35 addr_addr* 0.45
}
