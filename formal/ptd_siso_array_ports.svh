// =============================================================================
// ptd_siso_array_ports.svh : ports of ptd_siso_array_flat for the harnesses
// =============================================================================

    input logic clk,

    // controller
    input  logic                      half_job_switch,
    input  logic                      half_half_start,
    input  logic    [     HALF_W-1:0] half_half_index,
    input  logic                      half_constituent,
    input  logic                      half_hd_set,
    input  logic    [WIN_COUNT_W-1:0] ctl_windows,
    input  logic    [            1:0] ctl_memory,
    input  logic    [     POLY_W-1:0] ctl_poly_fb,
    input  logic    [     POLY_W-1:0] ctl_poly_ff,
    input  logic    [            1:0] ctl_dec_shift,
    input  logic                      ctl_ch_half,
    input  k_t                        ctl_steps,
    input  subwin_t                   ctl_subwins,
    input  logic    [ PAIR_CNT_W-1:0] ctl_pairs,
    input  logic    [    SCALE_W-1:0] ctl_scale,
    input  logic                      ctl_abandon,
    input  logic                      ctl_release_half,
    output logic                      ctl_ready,
    output logic                      ctl_done,
    output logic    [    FLIPS_W-1:0] ctl_flips,

    // channel store
    input  logic [ CH_BANKS-1:0][CH_DATA_W-1:0] llr_data,
    input  logic [TAIL_LLRS-1:0][ LLR_IN_W-1:0] llr_tail,
    output logic                                llr_half,
    output logic                                llr_release_half,
    output logic [ CH_BANKS-1:0]                llr_re,
    output logic [ CH_BANKS-1:0][ CH_ROW_W-1:0] llr_row,

    // extrinsic store
    input  logic                               ext_rd_valid,
    input  logic       [LANES-1:0][   K_W-1:0] ext_rd_addr,
    input  ext_entry_t [LANES-1:0]             ext_rd_entry,
    output logic                               ext_rd_ready,
    output logic       [LANES-1:0]             ext_wr_valid,
    output logic       [LANES-1:0][   K_W-1:0] ext_wr_addr,
    output ext_entry_t [LANES-1:0]             ext_wr_entry,
    output logic       [LANES-1:0][SOFT_W-1:0] ext_wr_soft_llr,
    input  logic                               ext_wr_ready,
    input  logic                               ext_wr_idle
