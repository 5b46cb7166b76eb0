// =============================================================================
// ptd_dma_rd_clients_flat.sv : DMA read clients, for layout
// =============================================================================

// The input client stands for the HARQ client, which is built alike. Buffer
// sizes and slots come from ptd_pkg, as in ptd_dma_rd.
module ptd_dma_rd_clients_flat
  import ptd_pkg::*;
#(
    parameter int unsigned CLIENTS    = 4,
    parameter int unsigned MAX_BURSTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Client requests and data
    input  logic     [CLIENTS-1:0]               req_valid,
    output logic     [CLIENTS-1:0]               req_ready,
    input  addr_t    [CLIENTS-1:0]               req_addr,
    input  dma_len_t [CLIENTS-1:0]               req_len,
    output logic     [CLIENTS-1:0]               data_valid,
    input  logic     [CLIENTS-1:0]               data_ready,
    output beat_t    [CLIENTS-1:0]               data,
    output logic     [CLIENTS-1:0][BEAT_OFS_W:0] data_bytes,
    output logic     [CLIENTS-1:0]               data_last,
    output logic     [CLIENTS-1:0]               data_err,
    output logic     [CLIENTS-1:0][         1:0] data_resp,

    // Burst requests
    output logic  [CLIENTS-1:0]                issue_valid,
    output addr_t [CLIENTS-1:0]                issue_addr,
    output logic  [CLIENTS-1:0][AXI_LEN_W-1:0] issue_len,
    input  logic  [CLIENTS-1:0]                issue_grant,

    // R beats, shared by the clients
    input  logic  [CLIENTS-1:0]                 beat_valid,
    input  logic  [        1:0]                 beat_resp,
    input  logic                                beat_last,
    output logic  [CLIENTS-1:0]                 beat_keep,
    output logic  [CLIENTS-1:0][BEAT_OFS_W-1:0] beat_shift,
    input  logic  [CLIENTS-1:0]                 store_valid,
    input  beat_t                               store_data
);

  localparam int unsigned CLIENT_ID[CLIENTS] = '{RD_DESC, RD_INPUT, RD_TABLE, RD_ENC_IN};

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    ptd_dma_rd_client #(
        .BUF_BEATS (dma_rd_buf_beats(CLIENT_ID[c])),
        .SLOTS     (dma_rd_slots(CLIENT_ID[c])),
        .OUT_DEPTH (3),
        .MAX_BURSTS(MAX_BURSTS)
    ) u_client (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (req_valid[c]),
        .req_ready  (req_ready[c]),
        .req_addr   (req_addr[c]),
        .req_len    (req_len[c]),
        .data_valid (data_valid[c]),
        .data_ready (data_ready[c]),
        .data       (data[c]),
        .data_bytes (data_bytes[c]),
        .data_last  (data_last[c]),
        .data_err   (data_err[c]),
        .data_resp  (data_resp[c]),
        .issue_valid(issue_valid[c]),
        .issue_addr (issue_addr[c]),
        .issue_len  (issue_len[c]),
        .issue_grant(issue_grant[c]),
        .beat_valid (beat_valid[c]),
        .beat_resp  (beat_resp),
        .beat_last  (beat_last),
        .beat_keep  (beat_keep[c]),
        .beat_shift (beat_shift[c]),
        .store_valid(store_valid[c]),
        .store_data (store_data)
    );
  end

endmodule
