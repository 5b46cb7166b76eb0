// =============================================================================
// ptd_array_glue_flat.sv : SISO array units outside the engines, for layout
// =============================================================================

// One row buffer stands for the eight of the array, as one engine does
module ptd_array_glue_flat
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tail
    input  logic                                     tail_start,
    input  logic       [          1:0]               tail_memory,
    input  logic       [   POLY_W-1:1]               tail_fb_taps,
    input  logic       [   POLY_W-1:1]               tail_ff_taps,
    input  logic       [          1:0]               tail_dec_shift,
    input  logic       [TAIL_LLRS-1:0][LLR_IN_W-1:0] tail_llrs,
    output logic                                     tail_valid,
    output state_vec_t [          1:0]               tail_beta,

    // Fetch
    input  logic                                    fetch_start,
    input  logic                                    fetch_stop,
    input  logic                                    fetch_first_half,
    input  logic                                    fetch_constituent,
    input  logic    [WIN_COUNT_W-1:0]               fetch_windows,
    input  subwin_t                                 fetch_subwins,
    input  logic                                    fetch_leave,
    input  logic                                    fetch_leave_slot,
    output logic    [   CH_BANKS-1:0]               fetch_re,
    output logic    [   CH_BANKS-1:0][CH_ROW_W-1:0] fetch_row,
    output logic                                    fetch_land,
    output logic                                    fetch_land_slot,
    output logic                                    fetch_land_parity,
    output logic    [    CHUNK_W-1:0]               fetch_land_chunk,
    output logic    [            1:0]               fetch_slot_ready,
    output logic    [            1:0]               fetch_slot_ready_next,

    // Row buffer
    input  logic                        rowbuf_land,
    input  logic                        rowbuf_land_slot,
    input  logic                        rowbuf_land_parity,
    input  logic    [              1:0] rowbuf_dec_shift,
    input  logic    [    CH_DATA_W-1:0] rowbuf_land_data,
    input  logic                        rowbuf_read_slot,
    input  logic    [PAIR_IN_ROW_W-1:0] rowbuf_read_pair,
    output llr_ch_t [              1:0] rowbuf_ls,
    output llr_ch_t [              1:0] rowbuf_lp,

    // Boundary pool
    input  logic       [WIN_COUNT_W-1:0] pool_windows,
    input  subwin_t                      pool_subwins,
    input  logic                         pool_constituent,
    input  logic                         pool_first_run,
    input  logic                         pool_edge_copy,
    input  state_vec_t [            1:0] pool_tail_beta,
    output state_vec_t [    ENGINES-1:0] pool_alpha0,
    input  logic       [    ENGINES-1:0] pool_aend_valid,
    input  state_vec_t [    ENGINES-1:0] pool_aend_vec,
    input  logic       [    ENGINES-1:0] pool_bend_req,
    input  subwin_t    [    ENGINES-1:0] pool_bend_idx,
    output state_vec_t [    ENGINES-1:0] pool_bend_vec,
    input  logic       [    ENGINES-1:0] pool_bstart_valid,
    input  subwin_t    [    ENGINES-1:0] pool_bstart_idx,
    input  state_vec_t [    ENGINES-1:0] pool_bstart_vec
);

  ptd_array_tail u_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (tail_start),
      .memory   (tail_memory),
      .fb_taps  (tail_fb_taps),
      .ff_taps  (tail_ff_taps),
      .dec_shift(tail_dec_shift),
      .tail     (tail_llrs),
      .valid    (tail_valid),
      .beta     (tail_beta)
  );

  ptd_array_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (fetch_start),
      .stop           (fetch_stop),
      .first_half     (fetch_first_half),
      .constituent    (fetch_constituent),
      .windows        (fetch_windows),
      .subwins        (fetch_subwins),
      .leave          (fetch_leave),
      .leave_slot     (fetch_leave_slot),
      .re             (fetch_re),
      .row            (fetch_row),
      .land           (fetch_land),
      .land_slot      (fetch_land_slot),
      .land_parity    (fetch_land_parity),
      .land_chunk     (fetch_land_chunk),
      .slot_ready     (fetch_slot_ready),
      .slot_ready_next(fetch_slot_ready_next)
  );

  ptd_array_rowbuf u_rowbuf (
      .clk        (clk),
      .land       (rowbuf_land),
      .land_slot  (rowbuf_land_slot),
      .land_parity(rowbuf_land_parity),
      .dec_shift  (rowbuf_dec_shift),
      .land_data  (rowbuf_land_data),
      .read_slot  (rowbuf_read_slot),
      .read_pair  (rowbuf_read_pair),
      .ls         (rowbuf_ls),
      .lp         (rowbuf_lp)
  );

  ptd_array_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .windows     (pool_windows),
      .subwins     (pool_subwins),
      .constituent (pool_constituent),
      .first_run   (pool_first_run),
      .edge_copy   (pool_edge_copy),
      .tail_beta   (pool_tail_beta),
      .alpha0      (pool_alpha0),
      .aend_valid  (pool_aend_valid),
      .aend_vec    (pool_aend_vec),
      .bend_req    (pool_bend_req),
      .bend_idx    (pool_bend_idx),
      .bend_vec    (pool_bend_vec),
      .bstart_valid(pool_bstart_valid),
      .bstart_idx  (pool_bstart_idx),
      .bstart_vec  (pool_bstart_vec)
  );

endmodule
