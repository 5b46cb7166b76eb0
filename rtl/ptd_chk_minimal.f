rtl/chk/ptd_agu_chk.sv
rtl/chk/ptd_agu_perm_chk.sv
rtl/chk/ptd_axi_chk.sv
rtl/chk/ptd_axil_chk.sv
rtl/chk/ptd_derm_chk.sv
rtl/chk/ptd_dma_arb_chk.sv
rtl/chk/ptd_dma_burst_gen_chk.sv
rtl/chk/ptd_dma_chk.sv
rtl/chk/ptd_dma_fifo_chk.sv
rtl/chk/ptd_dma_rd_client_chk.sv
rtl/chk/ptd_dma_wr_client_chk.sv
rtl/chk/ptd_dma_wr_chk.sv
rtl/chk/ptd_ext_store_chk.sv
rtl/chk/ptd_harq_order_chk.sv
rtl/chk/ptd_iter_ctrl_chk.sv
rtl/chk/ptd_job_queue_chk.sv
rtl/chk/ptd_jq_desc_model.sv
rtl/chk/ptd_jq_retire_chk.sv
rtl/chk/ptd_jq_fetch_chk.sv
rtl/chk/ptd_jq_order_chk.sv
rtl/chk/ptd_llr_store_chk.sv
rtl/chk/ptd_output_chk.sv
rtl/chk/ptd_perm_net_chk.sv
rtl/chk/ptd_siso_array_chk.sv
rtl/chk/ptd_siso_engine_chk.sv
rtl/chk/ptd_soft_rd_chk.sv
