// =============================================================================
// ptd_csr_flat.sv : flat-port wrapper of ptd_csr for layout
// =============================================================================

module ptd_csr_flat
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output addr_t [2-1:0] regs_ring_base,
    output logic [2-1:0][RING_LOG2_W-1:0] regs_ring_size,
    output logic [2-1:0] regs_ring_enable,
    output ring_idx_t [2-1:0] regs_ring_prod,
    output logic [2-1:0] regs_ring_reset,
    output addr_t regs_cpl_base,
    output logic [RING_LOG2_W-1:0] regs_cpl_size,
    output ring_idx_t regs_cpl_cons,
    output logic regs_cpl_cons_write,
    output logic regs_cpl_reset,
    output logic [IRQ_CAUSES-1:0] regs_irq_mask,
    output logic [IRQ_CAUSES-2:0] regs_irq_clear,
    output logic [COAL_COUNT_W-1:0] regs_coal_count,
    output logic [COAL_TIMEOUT_W-1:0] regs_coal_timeout,
    output logic regs_cpl_err_clear,
    input ring_idx_t [2-1:0] regs_ring_cons,
    input ring_idx_t regs_cpl_prod,
    input logic [IRQ_CAUSES-1:0] regs_irq_status,
    input logic regs_cpl_err_valid,
    input logic [1:0] regs_cpl_err_resp,
    input ring_idx_t regs_cpl_err_index,
    input logic regs_busy,
    input logic [2-1:0] regs_ring_active
);

  ptd_csr_if regs ();

  assign regs_ring_base = regs.ring_base;
  assign regs_ring_size = regs.ring_size;
  assign regs_ring_enable = regs.ring_enable;
  assign regs_ring_prod = regs.ring_prod;
  assign regs_ring_reset = regs.ring_reset;
  assign regs_cpl_base = regs.cpl_base;
  assign regs_cpl_size = regs.cpl_size;
  assign regs_cpl_cons = regs.cpl_cons;
  assign regs_cpl_cons_write = regs.cpl_cons_write;
  assign regs_cpl_reset = regs.cpl_reset;
  assign regs_irq_mask = regs.irq_mask;
  assign regs_irq_clear = regs.irq_clear;
  assign regs_coal_count = regs.coal_count;
  assign regs_coal_timeout = regs.coal_timeout;
  assign regs_cpl_err_clear = regs.cpl_err_clear;
  assign regs.ring_cons = regs_ring_cons;
  assign regs.cpl_prod = regs_cpl_prod;
  assign regs.irq_status = regs_irq_status;
  assign regs.cpl_err_valid = regs_cpl_err_valid;
  assign regs.cpl_err_resp = regs_cpl_err_resp;
  assign regs.cpl_err_index = regs_cpl_err_index;
  assign regs.busy = regs_busy;
  assign regs.ring_active = regs_ring_active;

  ptd_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .regs(regs.csr)
  );

endmodule
