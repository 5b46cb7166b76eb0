// =============================================================================
// ptd_cov_bind.sv : cover modules bound into the design
// =============================================================================

bind ptd_top ptd_cov_top #(
    .ENCODER_EN (ENCODER_EN),
    .HARQ_EN    (HARQ_EN),
    .TABLE_EN   (TABLE_EN),
    .SOFT_OUT_EN(SOFT_OUT_EN)
) u_cov_top (
    .clk           (clk),
    .rst_n         (rst_n),
    .rvalid        (m_axi_rvalid),
    .rready        (m_axi_rready),
    .rid           (m_axi_rid),
    .rresp         (m_axi_rresp),
    .bvalid        (m_axi_bvalid),
    .bready        (m_axi_bready),
    .bid           (m_axi_bid),
    .bresp         (m_axi_bresp),
    .record_valid  (dma_wr[WR_CPL].data_valid),
    .record_ready  (dma_wr[WR_CPL].data_ready),
    .record        (dma_wr[WR_CPL].data),
    .irq_status    (csr_regs.irq_status),
    .cpl_size      (csr_regs.cpl_size),
    .cpl_prod      (csr_regs.cpl_prod),
    .cpl_cons      (csr_regs.cpl_cons),
    .dec_done_valid(job_done.valid),
    .enc_done_valid(enc_done.valid),
    .done_valid    (job_done.valid),
    .done_ready    (job_done.ready),
    .done_status   (job_done.job.status),
    .done_k        (job_done.job.k),
    .done_windows  (job_done.job.windows),
    .done_memory   (job_done.job.memory),
    .done_period   (job_done.job.punct_period),
    .done_mask     (job_done.job.punct_mask),
    .done_e        (job_done.job.e),
    .done_harq     (job_done.job.harq_mode)
);

bind ptd_jq_check ptd_cov_check u_cov_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_windows (in_desc[56+:4]),
    .in_ring    (in_ring),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_status (out_job.status),
    .out_windows(out_job.windows)
);

bind ptd_perm_net ptd_cov_perm #(
    .LANE_COUNT(LANES)
) u_cov_perm (
    .clk       (clk),
    .rst_n     (rst_n),
    .table_mode(geom_table),
    .addr_valid(addr.valid),
    .addr_ready(addr.ready),
    .rd_pending(cur_pending),
    .rd_blocked(rd_blocked),
    .wr_valid  (ext_wr.valid != '0),
    .wr_ready  (ext_wr.ready),
    .wr_pending(wcur_pending),
    .wr_blocked(wr_blocked)
);

bind ptd_iter_ctrl ptd_cov_iter u_cov_iter (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state)
);

bind ptd_jq_fetch ptd_cov_fetch #(
    .COUNT_BITS($bits(issue_count)),
    .FILL_BITS ($bits(fill))
) u_cov_fetch (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue      (issue),
    .issue_count(issue_count),
    .fill       (fill),
    .fail       (fail)
);

bind ptd_jq_complete ptd_cov_cpl #(
    .BURST_BITS ($bits(burst)),
    .FLIGHT_BITS($bits(in_flight))
) u_cov_cpl (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .burst    (burst),
    .in_flight(in_flight),
    .rsp_take (rsp_take),
    .rsp_err  (cpl_wr.rsp_err)
);

bind ptd_dma_rd_client ptd_cov_dma #(
    .WRITE    (1'b0),
    .USED_BITS($bits(used))
) u_cov_dma (
    .clk  (clk),
    .rst_n(rst_n),
    .used (used),
    .error(beat_valid && beat_mark)
);

bind ptd_dma_wr_client ptd_cov_dma #(
    .WRITE    (1'b1),
    .USED_BITS($bits(used))
) u_cov_dma (
    .clk  (clk),
    .rst_n(rst_n),
    .used (used),
    .error(resp_valid && resp_code[1] && !slot_failed[resp_slot])
);
