// =============================================================================
// ptd_iter_ctrl_flat.sv : flat-port wrapper of ptd_iter_ctrl for layout
// =============================================================================

module ptd_iter_ctrl_flat
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_in_valid,
    input job_t job_in_job,
    output logic job_in_ready,
    output logic job_out_valid,
    output job_t job_out_job,
    input logic job_out_ready,
    output logic half_job_switch,
    output logic half_job_drop,
    output logic half_half_start,
    output logic [HALF_W-1:0] half_half_index,
    output logic half_constituent,
    output logic half_hd_set,
    input logic half_agu_ready,
    output logic [WIN_COUNT_W-1:0] siso_windows,
    output logic [1:0] siso_memory,
    output logic [POLY_W-1:0] siso_poly_fb,
    output logic [POLY_W-1:0] siso_poly_ff,
    output logic [1:0] siso_dec_shift,
    output logic siso_ch_half,
    output k_t siso_steps,
    output subwin_t siso_subwins,
    output logic [PAIR_CNT_W-1:0] siso_pairs,
    output logic [SCALE_W-1:0] siso_scale,
    output logic siso_abandon,
    output logic siso_release_half,
    input logic siso_ready,
    input logic siso_done,
    input logic [FLIPS_W-1:0] siso_flips,
    output logic crc_rd_re,
    output logic crc_rd_set,
    output logic [$clog2(K_MAX/64)-1:0] crc_rd_word,
    input logic [64-1:0] crc_rd_data,
    input logic set_release,
    input logic set_release_set,
    input logic wb_note,
    input logic wb_note_err,
    input logic [1:0] wb_note_resp
);

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_half_if half ();
  ptd_siso_ctl_if siso ();
  ptd_hd_rd_if crc_rd ();

  assign job_in.valid = job_in_valid;
  assign job_in.job = job_in_job;
  assign job_in_ready = job_in.ready;

  assign job_out_valid = job_out.valid;
  assign job_out_job = job_out.job;
  assign job_out.ready = job_out_ready;

  assign half_job_switch = half.job_switch;
  assign half_job_drop = half.job_drop;
  assign half_half_start = half.half_start;
  assign half_half_index = half.half_index;
  assign half_constituent = half.constituent;
  assign half_hd_set = half.hd_set;
  assign half.agu_ready = half_agu_ready;

  assign siso_windows = siso.windows;
  assign siso_memory = siso.memory;
  assign siso_poly_fb = siso.poly_fb;
  assign siso_poly_ff = siso.poly_ff;
  assign siso_dec_shift = siso.dec_shift;
  assign siso_ch_half = siso.ch_half;
  assign siso_steps = siso.steps;
  assign siso_subwins = siso.subwins;
  assign siso_pairs = siso.pairs;
  assign siso_scale = siso.scale;
  assign siso_abandon = siso.abandon;
  assign siso_release_half = siso.release_half;
  assign siso.ready = siso_ready;
  assign siso.done = siso_done;
  assign siso.flips = siso_flips;

  assign crc_rd_re = crc_rd.re;
  assign crc_rd_set = crc_rd.set;
  assign crc_rd_word = crc_rd.word;
  assign crc_rd.data = crc_rd_data;

  ptd_iter_ctrl u_iter_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .job_in(job_in.dst),
      .job_out(job_out.src),
      .half(half.ctrl),
      .siso(siso.ctrl),
      .crc_rd(crc_rd.reader),
      .set_release(set_release),
      .set_release_set(set_release_set),
      .wb_note(wb_note),
      .wb_note_err(wb_note_err),
      .wb_note_resp(wb_note_resp)
  );

endmodule
