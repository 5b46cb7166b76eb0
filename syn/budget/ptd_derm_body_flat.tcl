# =============================================================================
# ptd_derm_body_flat.tcl : port arrivals of ptd_derm_body_flat
# =============================================================================
set chain {
  *u_expand.row_room* 0.20 *u_expand.combine* 0.20 *u_expand.chunk_ready* 0.65
  *u_expand.r_done* 0.20 *u_wb.chunk_valid* 0.40 *u_wb.chunk_region* 0.30
  *u_wb.chunk_slot* 0.30 *u_wb.chunk_upper* 0.30 *u_wb.chunk_bank* 0.30
  *u_wb.re 0.55 *u_wb.rbank* 0.55 *u_wb.rrow* 0.55 *u_wb.ncb* 0.50
  llr_re 0.70 llr_rbank* 0.70 llr_rrow* 0.70 job_in_job* 0.30 *u_wb.start 0.65
  *u_in_bytes.flush* 0.65 *u_harq_bytes.flush* 0.65 *u_expand.start 0.65
}
