rtl/ptd_pkg.sv
rtl/ptd_array_pkg.sv
rtl/ptd_derm_pkg.sv
rtl/ptd_siso_pkg.sv
rtl/ptd_addr_if.sv
rtl/ptd_bank_if.sv
rtl/ptd_csr_if.sv
rtl/ptd_dma_rd_if.sv
rtl/ptd_dma_wr_if.sv
rtl/ptd_ext_rd_if.sv
rtl/ptd_ext_wr_if.sv
rtl/ptd_half_if.sv
rtl/ptd_hd_rd_if.sv
rtl/ptd_job_if.sv
rtl/ptd_llr_rd_if.sv
rtl/ptd_llr_wr_if.sv
rtl/ptd_siso_ctl_if.sv
rtl/ptd_soft_rd_if.sv
rtl/ptd_agu.sv
rtl/ptd_agu_prep.sv
rtl/ptd_agu_table.sv
rtl/ptd_array_fetch.sv
rtl/ptd_array_pool.sv
rtl/ptd_array_rowbuf.sv
rtl/ptd_array_tail.sv
rtl/ptd_csr.sv
rtl/ptd_derm.sv
rtl/ptd_derm_bytes.sv
rtl/ptd_derm_expand.sv
rtl/ptd_derm_rows.sv
rtl/ptd_derm_setup.sv
rtl/ptd_derm_walk.sv
rtl/ptd_derm_wb.sv
rtl/ptd_dma.sv
rtl/ptd_dma_arb.sv
rtl/ptd_dma_burst_gen.sv
rtl/ptd_dma_fifo.sv
rtl/ptd_dma_rd.sv
rtl/ptd_dma_rd_client.sv
rtl/ptd_dma_rd_idle.sv
rtl/ptd_dma_wr.sv
rtl/ptd_dma_wr_client.sv
rtl/ptd_dma_wr_idle.sv
rtl/ptd_ext_banks.sv
rtl/ptd_ext_hd_port.sv
rtl/ptd_ext_sets.sv
rtl/ptd_ext_soft.sv
rtl/ptd_ext_store.sv
rtl/ptd_iter_crc.sv
rtl/ptd_iter_ctrl.sv
rtl/ptd_job_queue.sv
rtl/ptd_jq_check.sv
rtl/ptd_jq_complete.sv
rtl/ptd_jq_fetch.sv
rtl/ptd_jq_irq.sv
rtl/ptd_jq_qpp.sv
rtl/ptd_jq_ring.sv
rtl/ptd_llr_store.sv
rtl/ptd_output.sv
rtl/ptd_perm_blocked.sv
rtl/ptd_perm_map.sv
rtl/ptd_perm_net.sv
rtl/ptd_ram_1r1w.sv
rtl/ptd_ram_1r1w_mask.sv
rtl/ptd_ram_sp.sv
rtl/ptd_siso_acs4.sv
rtl/ptd_siso_array.sv
rtl/ptd_siso_bmu.sv
rtl/ptd_siso_bwd.sv
rtl/ptd_siso_engine.sv
rtl/ptd_siso_fwd.sv
rtl/ptd_siso_labels.sv
rtl/ptd_siso_llr.sv
rtl/ptd_siso_scale.sv
rtl/ptd_siso_swbuf.sv
rtl/ptd_top.sv
