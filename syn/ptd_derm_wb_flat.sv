// =============================================================================
// ptd_derm_wb_flat.sv : HARQ write-back of ptd_derm, for layout
// =============================================================================

module ptd_derm_wb_flat
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  logic        start,
    input  addr_t       harq_addr,
    input  ncb_t        ncb,
    input  logic  [2:0] two_m,
    output logic        done,
    output logic        err,
    output logic  [1:0] resp,

    // Walk
    input  logic                    chunk_valid,
    output logic                    chunk_advance,
    input  region_e                 chunk_region,
    input  logic    [    LEN_W-1:0] chunk_len,
    input  logic                    chunk_upper,
    input  logic                    chunk_unit_last,
    input  logic    [CH_BANK_W-1:0] chunk_bank,
    input  logic    [   SLOT_W-1:0] chunk_slot,

    // Channel-store read-back
    output logic                   re,
    output logic   [CH_BANK_W-1:0] rbank,
    output logic   [ CH_ROW_W-1:0] rrow,
    input  lanes_t                 rdata,
    input  tail_t                  tail,

    // HARQ write client
    output logic           harq_wr_req_valid,
    output addr_t          harq_wr_req_addr,
    output dma_len_t       harq_wr_req_len,
    input  logic           harq_wr_req_ready,
    output logic           harq_wr_data_valid,
    output beat_t          harq_wr_data,
    output logic           harq_wr_data_last,
    input  logic           harq_wr_data_ready,
    input  logic           harq_wr_rsp_valid,
    input  logic           harq_wr_rsp_err,
    input  logic     [1:0] harq_wr_rsp_resp,
    output logic           harq_wr_rsp_ready
);

  ptd_dma_wr_if harq_wr ();

  assign harq_wr_req_valid = harq_wr.req_valid;
  assign harq_wr_req_addr = harq_wr.req_addr;
  assign harq_wr_req_len = harq_wr.req_len;
  assign harq_wr.req_ready = harq_wr_req_ready;
  assign harq_wr_data_valid = harq_wr.data_valid;
  assign harq_wr_data = harq_wr.data;
  assign harq_wr_data_last = harq_wr.data_last;
  assign harq_wr.data_ready = harq_wr_data_ready;
  assign harq_wr.rsp_valid = harq_wr_rsp_valid;
  assign harq_wr.rsp_err = harq_wr_rsp_err;
  assign harq_wr.rsp_resp = harq_wr_rsp_resp;
  assign harq_wr_rsp_ready = harq_wr.rsp_ready;

  ptd_derm_wb u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .harq_addr      (harq_addr),
      .ncb            (ncb),
      .two_m          (two_m),
      .done           (done),
      .err            (err),
      .resp           (resp),
      .chunk_valid    (chunk_valid),
      .chunk_advance  (chunk_advance),
      .chunk_region   (chunk_region),
      .chunk_len      (chunk_len),
      .chunk_upper    (chunk_upper),
      .chunk_unit_last(chunk_unit_last),
      .chunk_bank     (chunk_bank),
      .chunk_slot     (chunk_slot),
      .re             (re),
      .rbank          (rbank),
      .rrow           (rrow),
      .rdata          (rdata),
      .tail           (tail),
      .harq_wr        (harq_wr.client)
  );

endmodule
