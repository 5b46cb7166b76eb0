// =============================================================================
// ptd_dma_wr_clients_flat.sv : DMA write clients, for layout
// =============================================================================

// The HARQ client stands for the hard-decision and soft-output clients, which
// are built alike. Buffer sizes and slots come from ptd_pkg, as in ptd_dma_wr.
module ptd_dma_wr_clients_flat
  import ptd_pkg::*;
#(
    parameter int unsigned CLIENTS    = 3,
    parameter int unsigned MAX_BURSTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Client requests, data and responses
    input  logic     [CLIENTS-1:0]      req_valid,
    output logic     [CLIENTS-1:0]      req_ready,
    input  addr_t    [CLIENTS-1:0]      req_addr,
    input  dma_len_t [CLIENTS-1:0]      req_len,
    input  logic     [CLIENTS-1:0]      data_valid,
    output logic     [CLIENTS-1:0]      data_ready,
    input  beat_t    [CLIENTS-1:0]      data,
    input  logic     [CLIENTS-1:0]      data_last,
    output logic     [CLIENTS-1:0]      rsp_valid,
    input  logic     [CLIENTS-1:0]      rsp_ready,
    output logic     [CLIENTS-1:0]      rsp_err,
    output logic     [CLIENTS-1:0][1:0] rsp_resp,

    // Burst requests
    output logic  [CLIENTS-1:0]                 issue_valid,
    output addr_t [CLIENTS-1:0]                 issue_addr,
    output logic  [CLIENTS-1:0][ AXI_LEN_W-1:0] issue_len,
    output logic  [CLIENTS-1:0]                 issue_first,
    output logic  [CLIENTS-1:0]                 issue_last,
    output logic  [CLIENTS-1:0][BEAT_OFS_W-1:0] issue_shift,
    output logic  [CLIENTS-1:0][BEAT_OFS_W-1:0] issue_end_lane,
    output logic  [CLIENTS-1:0]                 issue_extra,
    input  logic  [CLIENTS-1:0]                 issue_grant,

    // Write responses, the code shared by the clients
    input logic [CLIENTS-1:0] resp_valid,
    input logic [        1:0] resp_code,

    // Buffer reads for the W engine
    input  logic  [CLIENTS-1:0] buf_re,
    output beat_t [CLIENTS-1:0] buf_rdata
);

  localparam int unsigned CLIENT_ID[CLIENTS] = '{WR_HARQ, WR_CPL, WR_ENC_OUT};

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    ptd_dma_wr_client #(
        .BUF_BEATS (dma_wr_buf_beats(CLIENT_ID[c])),
        .SLOTS     (dma_wr_slots(CLIENT_ID[c])),
        .MAX_BURSTS(MAX_BURSTS)
    ) u_client (
        .clk           (clk),
        .rst_n         (rst_n),
        .req_valid     (req_valid[c]),
        .req_ready     (req_ready[c]),
        .req_addr      (req_addr[c]),
        .req_len       (req_len[c]),
        .data_valid    (data_valid[c]),
        .data_ready    (data_ready[c]),
        .data          (data[c]),
        .data_last     (data_last[c]),
        .rsp_valid     (rsp_valid[c]),
        .rsp_ready     (rsp_ready[c]),
        .rsp_err       (rsp_err[c]),
        .rsp_resp      (rsp_resp[c]),
        .issue_valid   (issue_valid[c]),
        .issue_addr    (issue_addr[c]),
        .issue_len     (issue_len[c]),
        .issue_first   (issue_first[c]),
        .issue_last    (issue_last[c]),
        .issue_shift   (issue_shift[c]),
        .issue_end_lane(issue_end_lane[c]),
        .issue_extra   (issue_extra[c]),
        .issue_grant   (issue_grant[c]),
        .resp_valid    (resp_valid[c]),
        .resp_code     (resp_code),
        .buf_re        (buf_re[c]),
        .buf_rdata     (buf_rdata[c])
    );
  end

endmodule
