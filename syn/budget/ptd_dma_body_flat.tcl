# =============================================================================
# ptd_dma_body_flat.tcl : port arrivals of ptd_dma_body_flat
# =============================================================================
set chain {
  *u_rd.g_client*.beat_valid* 0.25 *u_rd.g_client*.beat_resp* 0.25
  *u_wr.g_client*.resp_valid* 0.25 *u_wr.g_client*.resp_code* 0.25
  *g_client*.issue_valid* 0.50 *g_client*.issue_grant* 0.75
}
