# =============================================================================
# ptd_perm_net_flat.tcl : port arrivals of ptd_perm_net_flat
# =============================================================================
set chain {
  half_job_switch* 0.20 half_half_start* 0.20 addr_ready 0.40
  banks_rd_entry* 0.25 addr_addr* 0.45 ext_wr_addr* 0.45 ext_wr_idle 0.35
}
