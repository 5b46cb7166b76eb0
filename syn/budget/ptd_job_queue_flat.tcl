# =============================================================================
# ptd_job_queue_flat.tcl : port arrivals of ptd_job_queue_flat
# =============================================================================
set chain {
  regs_busy* 0.20 regs_cpl_err_index* 0.20 regs_cpl_err_resp* 0.20
  regs_cpl_err_valid* 0.20 regs_irq_status* 0.20 regs_cpl_prod* 0.20
  regs_ring_cons* 0.20 regs_cpl_reset* 0.75 regs_cpl_cons_write* 0.75
  regs_ring_base* 0.20 regs_ring_prod* 0.20 regs_cpl_base* 0.20 regs_cpl_cons* 0.20
  dec_done_valid 0.30 enc_done_valid 0.30 desc_rd_data_valid 0.45 regs_ring_active* 0.35
}
