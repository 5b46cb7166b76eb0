// =============================================================================
// ptd_top.sv : Pinios-TDEC turbo codec top level
// =============================================================================

module ptd_top
  import ptd_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // interrupt
    output logic irq
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  ptd_csr_if csr_regs ();

  ptd_dma_rd_if dma_rd[RD_CLIENTS] ();
  ptd_dma_wr_if dma_wr[WR_CLIENTS] ();

  ptd_job_if job_fetched ();
  ptd_job_if job_setup ();
  ptd_job_if job_loaded ();
  ptd_job_if job_decoded ();
  ptd_job_if job_done ();
  ptd_job_if enc_job ();
  ptd_job_if enc_done ();

  ptd_llr_wr_if llr_load ();
  ptd_llr_rd_if llr_read ();
  ptd_half_if half_ctl ();
  ptd_siso_ctl_if siso_ctl ();
  ptd_addr_if ilv_addr ();
  ptd_ext_rd_if ext_rd ();
  ptd_ext_wr_if ext_wr ();
  ptd_bank_if ext_banks ();
  ptd_hd_rd_if crc_hd ();
  ptd_hd_rd_if out_hd ();
  ptd_soft_rd_if out_soft ();

  logic       set_release;
  logic       set_release_set;
  logic       wb_note;
  logic       wb_note_err;
  logic [1:0] wb_note_resp;

  // ===========================================================================
  // Register file and job queue
  // ===========================================================================
  ptd_csr #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .regs          (csr_regs.csr)
  );

  ptd_job_queue #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_job_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .regs    (csr_regs.jq),
      .desc_rd (dma_rd[RD_DESC].client),
      .cpl_wr  (dma_wr[WR_CPL].client),
      .dec_job (job_fetched.src),
      .dec_done(job_done.dst),
      .enc_job (enc_job.src),
      .enc_done(enc_done.dst),
      .irq     (irq)
  );

  // ===========================================================================
  // DMA
  // ===========================================================================
  ptd_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd           (dma_rd),
      .wr           (dma_wr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ===========================================================================
  // Load stage
  // ===========================================================================
  ptd_agu #(
      .TABLE_EN(TABLE_EN)
  ) u_agu (
      .clk     (clk),
      .rst_n   (rst_n),
      .job_in  (job_fetched.dst),
      .job_out (job_setup.src),
      .loaded  (job_loaded.mon),
      .table_rd(dma_rd[RD_TABLE].client),
      .half    (half_ctl.agu),
      .addr    (ilv_addr.src),
      .wb_note (wb_note)
  );

  ptd_derm #(
      .HARQ_EN(HARQ_EN)
  ) u_derm (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_in      (job_setup.dst),
      .job_out     (job_loaded.src),
      .in_rd       (dma_rd[RD_INPUT].client),
      .harq_rd     (dma_rd[RD_HARQ].client),
      .harq_wr     (dma_wr[WR_HARQ].client),
      .llr         (llr_load.load),
      .wb_note     (wb_note),
      .wb_note_err (wb_note_err),
      .wb_note_resp(wb_note_resp)
  );

  ptd_llr_store u_llr_store (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (llr_load.store),
      .decode(llr_read.store)
  );

  // ===========================================================================
  // Decode stage
  // ===========================================================================
  ptd_iter_ctrl u_iter_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_in         (job_loaded.dst),
      .job_out        (job_decoded.src),
      .half           (half_ctl.ctrl),
      .siso           (siso_ctl.ctrl),
      .crc_rd         (crc_hd.reader),
      .set_release    (set_release),
      .set_release_set(set_release_set),
      .wb_note        (wb_note),
      .wb_note_err    (wb_note_err),
      .wb_note_resp   (wb_note_resp)
  );

  ptd_siso_array u_siso_array (
      .clk   (clk),
      .rst_n (rst_n),
      .half  (half_ctl.unit),
      .ctl   (siso_ctl.array),
      .llr   (llr_read.decode),
      .ext_rd(ext_rd.dst),
      .ext_wr(ext_wr.src)
  );

  ptd_perm_net u_perm_net (
      .clk   (clk),
      .rst_n (rst_n),
      .half  (half_ctl.unit),
      .addr  (ilv_addr.dst),
      .ext_rd(ext_rd.src),
      .ext_wr(ext_wr.dst),
      .banks (ext_banks.perm)
  );

  ptd_ext_store #(
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_ext_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .banks  (ext_banks.store),
      .crc_rd (crc_hd.store),
      .out_rd (out_hd.store),
      .soft_rd(out_soft.store)
  );

  // ===========================================================================
  // Output stage
  // ===========================================================================
  ptd_output #(
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_in         (job_decoded.dst),
      .job_out        (job_done.src),
      .hd_rd          (out_hd.reader),
      .soft_rd        (out_soft.reader),
      .hard_wr        (dma_wr[WR_HARD].client),
      .soft_wr        (dma_wr[WR_SOFT].client),
      .set_release    (set_release),
      .set_release_set(set_release_set)
  );

  // ===========================================================================
  // Transmit path
  // ===========================================================================
  if (ENCODER_EN) begin : g_encoder
    ptd_encoder u_encoder (
        .clk    (clk),
        .rst_n  (rst_n),
        .job_in (enc_job.dst),
        .job_out(enc_done.src),
        .in_rd  (dma_rd[RD_ENC_IN].client),
        .out_wr (dma_wr[WR_ENC_OUT].client)
    );
  end else begin : g_no_encoder
    ptd_dma_rd_idle u_enc_rd_idle (.port(dma_rd[RD_ENC_IN].client));
    ptd_dma_wr_idle u_enc_wr_idle (.port(dma_wr[WR_ENC_OUT].client));
    assign enc_job.ready  = 1'b0;
    assign enc_done.valid = 1'b0;
    assign enc_done.job   = '0;
  end

endmodule
