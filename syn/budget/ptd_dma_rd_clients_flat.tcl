# =============================================================================
# ptd_dma_rd_clients_flat.tcl : port arrivals of ptd_dma_rd_clients_flat
# =============================================================================
set chain {
  beat_valid* 0.25 beat_resp* 0.25 issue_valid* 0.50 issue_grant* 0.75
}
