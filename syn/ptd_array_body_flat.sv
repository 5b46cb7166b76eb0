// =============================================================================
// ptd_array_body_flat.sv : ptd_siso_array without its engines, for layout
// =============================================================================

module ptd_array_body_flat
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic half_job_switch,
    input logic half_half_start,
    input logic [HALF_W-1:0] half_half_index,
    input logic half_constituent,
    input logic half_hd_set,
    input logic [WIN_COUNT_W-1:0] ctl_windows,
    input logic [1:0] ctl_memory,
    input logic [POLY_W-1:0] ctl_poly_fb,
    input logic [POLY_W-1:0] ctl_poly_ff,
    input logic [1:0] ctl_dec_shift,
    input logic ctl_ch_half,
    input k_t ctl_steps,
    input subwin_t ctl_subwins,
    input logic [PAIR_CNT_W-1:0] ctl_pairs,
    input logic [SCALE_W-1:0] ctl_scale,
    input logic ctl_abandon,
    input logic ctl_release_half,
    output logic ctl_ready,
    output logic ctl_done,
    output logic [FLIPS_W-1:0] ctl_flips,
    output logic llr_half,
    output logic [CH_BANKS-1:0] llr_re,
    output logic [CH_BANKS-1:0][CH_ROW_W-1:0] llr_row,
    input logic [CH_BANKS-1:0][CH_DATA_W-1:0] llr_data,
    input logic [TAIL_LLRS-1:0][LLR_IN_W-1:0] llr_tail,
    output logic llr_release_half,
    input logic ext_rd_valid,
    input logic [LANES-1:0][K_W-1:0] ext_rd_addr,
    input ext_entry_t [LANES-1:0] ext_rd_entry,
    output logic ext_rd_ready,
    output logic [LANES-1:0] ext_wr_valid,
    output logic [LANES-1:0][K_W-1:0] ext_wr_addr,
    output ext_entry_t [LANES-1:0] ext_wr_entry,
    output logic [LANES-1:0][SOFT_W-1:0] ext_wr_soft_llr,
    input logic ext_wr_ready,
    input logic ext_wr_idle
);

  ptd_half_if half ();
  ptd_siso_ctl_if ctl ();
  ptd_llr_rd_if llr ();
  ptd_ext_rd_if ext_rd ();
  ptd_ext_wr_if ext_wr ();

  assign half.job_switch = half_job_switch;
  assign half.half_start = half_half_start;
  assign half.half_index = half_half_index;
  assign half.constituent = half_constituent;
  assign half.hd_set = half_hd_set;

  assign ctl.windows = ctl_windows;
  assign ctl.memory = ctl_memory;
  assign ctl.poly_fb = ctl_poly_fb;
  assign ctl.poly_ff = ctl_poly_ff;
  assign ctl.dec_shift = ctl_dec_shift;
  assign ctl.ch_half = ctl_ch_half;
  assign ctl.steps = ctl_steps;
  assign ctl.subwins = ctl_subwins;
  assign ctl.pairs = ctl_pairs;
  assign ctl.scale = ctl_scale;
  assign ctl.abandon = ctl_abandon;
  assign ctl.release_half = ctl_release_half;
  assign ctl_ready = ctl.ready;
  assign ctl_done = ctl.done;
  assign ctl_flips = ctl.flips;

  assign llr_half = llr.half;
  assign llr_re = llr.re;
  assign llr_row = llr.row;
  assign llr.data = llr_data;
  assign llr.tail = llr_tail;
  assign llr_release_half = llr.release_half;

  assign ext_rd.valid = ext_rd_valid;
  assign ext_rd.addr = ext_rd_addr;
  assign ext_rd.entry = ext_rd_entry;
  assign ext_rd_ready = ext_rd.ready;

  assign ext_wr_valid = ext_wr.valid;
  assign ext_wr_addr = ext_wr.addr;
  assign ext_wr_entry = ext_wr.entry;
  assign ext_wr_soft_llr = ext_wr.soft_llr;
  assign ext_wr.ready = ext_wr_ready;
  assign ext_wr.idle = ext_wr_idle;

  ptd_siso_array u_siso_array (
      .clk(clk),
      .rst_n(rst_n),
      .half(half.unit),
      .ctl(ctl.array),
      .llr(llr.decode),
      .ext_rd(ext_rd.dst),
      .ext_wr(ext_wr.src)
  );

endmodule
