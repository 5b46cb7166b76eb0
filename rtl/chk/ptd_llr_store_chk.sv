// =============================================================================
// ptd_llr_store_chk.sv : channel-store half ownership checks
// =============================================================================

module ptd_llr_store_chk
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] busy,

    // load side
    input logic                 load_we,
    input logic                 load_re,
    input logic                 load_half,
    input logic                 load_copy,
    input logic                 load_rhalf,
    input logic [CH_BANK_W-1:0] load_bank,
    input logic [CH_BANK_W-1:0] load_rbank,
    input logic                 load_tail_we,
    input logic                 load_loaded,

    // decode side
    input logic                decode_half,
    input logic [CH_BANKS-1:0] decode_re,
    input logic                decode_release
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Ownership
  // ===========================================================================
  a_no_write_busy :
  assert property (load_we |-> !busy[load_half] && !(load_copy && busy[!load_half]))
  else $error("llr_store: write to a half that is being decoded");

  a_no_tail_busy :
  assert property (load_tail_we |-> !busy[load_half])
  else $error("llr_store: tail write to a half that is being decoded");

  a_no_load_read_busy :
  assert property (load_re |-> !busy[load_rhalf])
  else $error("llr_store: loader read from a half that is being decoded");

  a_decode_busy :
  assert property (decode_re != '0 |-> busy[decode_half])
  else $error("llr_store: decoder read from a half that is not loaded");

  a_loaded_free :
  assert property (load_loaded |-> !busy[load_half])
  else $error("llr_store: loaded pulse for a busy half");

  a_release_busy :
  assert property (decode_release |-> busy[decode_half])
  else $error("llr_store: release of a free half");

  // Each macro has one port
  a_one_access :
  assert property (!(load_we && load_re && load_bank == load_rbank &&
      (load_rhalf == load_half || load_copy)))
  else $error("llr_store: loader write and read on one bank");

endmodule

bind ptd_llr_store ptd_llr_store_chk u_llr_store_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (busy_q),
    .load_we       (load.we),
    .load_re       (load.re),
    .load_half     (load.half),
    .load_copy     (load.copy),
    .load_rhalf    (load.rhalf),
    .load_bank     (load.bank),
    .load_rbank    (load.rbank),
    .load_tail_we  (load.tail_we),
    .load_loaded   (load.loaded),
    .decode_half   (decode.half),
    .decode_re     (decode.re),
    .decode_release(decode.release_half)
);
