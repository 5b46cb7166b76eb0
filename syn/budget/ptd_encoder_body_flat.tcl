# =============================================================================
# ptd_encoder_body_flat.tcl : port arrivals of ptd_encoder_body_flat
# =============================================================================
# The encode start loads every slot of the ring, so the state of the lanes
# comes in early and the start leaves late. The write start and leave form a
# chain through the output piece.
set chain {
  *u_core.idle 0.30 *u_core.finishing 0.40 *u_core.start 0.70
  *u_core.job* 0.60 *u_core.in_base* 0.60 *u_core.bank_raddr* 0.60
  *u_core.tbl_data_valid 0.60 *u_core.tbl_data_ready 0.30 *u_core.tbl_bad 0.60
  *u_rate_match.setup_busy 0.35 *u_rate_match.setup_ready* 0.35
  *u_rate_match.setup_start 0.65 *u_rate_match.setup_free 0.65 *u_rate_match.start 0.65
  *u_rate_match.job* 0.40
  *u_write.idle 0.25 *u_write.job* 0.35 *u_write.start 0.40 *u_write.leave 0.65
  *u_write.complete 0.30 job_out_valid 0.30
}
