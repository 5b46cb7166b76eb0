# =============================================================================
# ptd_siso_array_flat.tcl : port arrivals of ptd_siso_array_flat
# =============================================================================
set chain {
  *u_engine.out_* 0.35 *u_engine.busy* 0.35 half_job_switch* 0.20
  *u_engine.rst_n 0.35
  *u_rowbuf.read_* 0.20 *u_rowbuf.ls* 0.47 *u_rowbuf.land_data* 0.62
  *u_pool.constituent 0.20 *u_pool.edge_copy 0.20 *u_pool.first_run 0.20
  *u_pool.tail_beta* 0.20
  ext_wr_addr* 0.45 ext_wr_idle 0.35
}
