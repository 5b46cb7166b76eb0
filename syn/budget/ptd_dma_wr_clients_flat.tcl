# =============================================================================
# ptd_dma_wr_clients_flat.tcl : port arrivals of ptd_dma_wr_clients_flat
# =============================================================================
set chain {
  resp_valid* 0.25 resp_code* 0.25 issue_valid* 0.50 issue_grant* 0.75
}
