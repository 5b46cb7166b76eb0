# =============================================================================
# ptd_enc_output_flat.tcl : port arrivals of ptd_enc_output_flat
# =============================================================================
set chain {
  setup_busy 0.35 setup_ready* 0.35 setup_start 0.65 setup_free 0.65 rate_start 0.65
  rate_job* 0.40
  write_idle 0.25 write_job* 0.35 write_start 0.40 write_leave 0.65
  complete 0.30
}
