// =============================================================================
// ptd_enc_cbuf.sv : circular-buffer rings and their word assembly
// =============================================================================

// Word w of a job holds positions 64 w to 64 w + 63. The systematic RAM is
// valid below K + 2m and the parity RAM from K + 2m, whose words are counted
// from the one holding position K + 2m. Each job's words start at its own
// base and wrap at the end of the RAM.
module ptd_enc_cbuf
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // groups, the tails with the last one
    input logic                        in_valid,
    input logic                        in_first,
    input logic                        in_last,
    input logic                        in_half,
    input logic      [  ENC_LANES-1:0] in_sys_bits,
    input logic      [2*ENC_LANES-1:0] in_par_bits,
    input logic      [  TAIL_BITS-1:0] in_tail_sys,
    input logic      [  TAIL_BITS-1:0] in_tail_par,
    input logic      [            1:0] in_memory,
    input sys_addr_t                   in_sys_base,
    input par_addr_t                   in_par_base,
    input logic      [   CB_OFS_W-1:0] in_boundary_ofs,

    // one pulse per job and RAM once its last word is written
    output logic sys_close,
    output logic par_close,

    // rate matcher reads
    input  logic      sys_re,
    input  sys_addr_t sys_raddr,
    output cb_word_t  sys_rdata,
    input  logic      par_re,
    input  par_addr_t par_raddr,
    output cb_word_t  par_rdata
);

  localparam int unsigned WIDE_W = 2 * CB_WORD;
  localparam int unsigned JOIN_W = CB_OFS_W + 2;

  // ===========================================================================
  // Systematic words
  // ===========================================================================
  logic       [CB_OFS_W-1:0] sys_ofs;
  cb_windex_t                sys_word;
  cb_word_t                  sys_acc;
  logic       [  WIDE_W-1:0] sys_chunk;
  logic       [  WIDE_W-1:0] sys_joined;
  logic       [  JOIN_W-1:0] sys_fill;
  logic       [  JOIN_W-1:0] sys_width;
  logic       [CB_OFS_W-1:0] sys_start;
  cb_windex_t                sys_at;
  logic                      sys_full;
  logic                      sys_spill;

  always_comb begin
    sys_chunk = WIDE_W'(in_half ? in_sys_bits[HALF_LANES-1:0] : in_sys_bits);
    sys_width = in_half ? JOIN_W'(HALF_LANES) : JOIN_W'(ENC_LANES);
    if (in_last) begin
      sys_chunk = sys_chunk | (WIDE_W'(in_tail_sys) << sys_width);
      sys_width = sys_width + JOIN_W'({in_memory, 1'b0});
    end
    sys_start  = in_first ? '0 : sys_ofs;
    sys_at     = in_first ? '0 : sys_word;
    sys_joined = WIDE_W'(in_first ? '0 : sys_acc) | (sys_chunk << sys_start);
    sys_fill   = JOIN_W'(sys_start) + sys_width;
  end

  assign sys_full  = sys_fill >= JOIN_W'(CB_WORD);
  assign sys_spill = in_last && sys_fill > JOIN_W'(CB_WORD);

  // The first group of a job reads none of these registers or their parity
  // twins, so they need no reset
  always_ff @(posedge clk) begin
    if (in_valid) begin
      sys_ofs  <= sys_fill[CB_OFS_W-1:0];
      sys_word <= sys_at + cb_windex_t'(sys_full);
      sys_acc  <= sys_full ? sys_joined[WIDE_W-1:CB_WORD] : sys_joined[CB_WORD-1:0];
    end
  end

  // ===========================================================================
  // Parity words
  // ===========================================================================
  logic       [CB_OFS_W-1:0] par_ofs;
  cb_windex_t                par_word;
  cb_word_t                  par_acc;
  logic       [  WIDE_W-1:0] par_chunk;
  logic       [  WIDE_W-1:0] par_joined;
  logic       [  JOIN_W-1:0] par_fill;
  logic       [  JOIN_W-1:0] par_width;
  logic       [CB_OFS_W-1:0] par_start;
  cb_windex_t                par_at;
  logic                      par_full;
  logic                      par_spill;

  always_comb begin
    par_chunk = WIDE_W'(in_half ? in_par_bits[ENC_LANES-1:0] : in_par_bits);
    par_width = in_half ? JOIN_W'(ENC_LANES) : JOIN_W'(2 * ENC_LANES);
    if (in_last) begin
      par_chunk = par_chunk | (WIDE_W'(in_tail_par) << par_width);
      par_width = par_width + JOIN_W'({in_memory, 1'b0});
    end
    par_start  = in_first ? in_boundary_ofs : par_ofs;
    par_at     = in_first ? '0 : par_word;
    par_joined = WIDE_W'(in_first ? '0 : par_acc) | (par_chunk << par_start);
    par_fill   = JOIN_W'(par_start) + par_width;
  end

  assign par_full  = par_fill >= JOIN_W'(CB_WORD);
  assign par_spill = in_last && par_fill > JOIN_W'(CB_WORD);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      par_ofs  <= par_fill[CB_OFS_W-1:0];
      par_word <= par_at + cb_windex_t'(par_full);
      par_acc  <= par_full ? par_joined[WIDE_W-1:CB_WORD] : par_joined[CB_WORD-1:0];
    end
  end

  // ===========================================================================
  // Write queues
  // ===========================================================================
  // A full word is written at once. The last group of a job also writes its
  // partial word, so it can add two entries in one cycle.
  logic      sys_push_low;
  logic      sys_push_high;
  sys_addr_t sys_low_addr;
  logic      par_push_low;
  logic      par_push_high;
  par_addr_t par_low_addr;

  assign sys_push_low  = in_valid && (sys_full || in_last);
  assign sys_push_high = in_valid && sys_spill;
  assign sys_low_addr  = in_sys_base + sys_addr_t'(sys_at);
  assign par_push_low  = in_valid && (par_full || in_last);
  assign par_push_high = in_valid && par_spill;
  assign par_low_addr  = in_par_base + par_addr_t'(par_at);

  logic      sys_we;
  sys_addr_t sys_waddr;
  cb_word_t  sys_wdata;
  logic      par_we;
  par_addr_t par_waddr;
  cb_word_t  par_wdata;

  ptd_enc_wqueue #(
      .WORD_ADDR_W(SYS_ADDR_W)
  ) u_sys_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .low_valid (sys_push_low),
      .low_addr  (sys_low_addr),
      .low_data  (sys_joined[CB_WORD-1:0]),
      .low_close (in_last && !sys_spill),
      .high_valid(sys_push_high),
      .high_addr (sys_low_addr + 1'b1),
      .high_data (sys_joined[WIDE_W-1:CB_WORD]),
      .we        (sys_we),
      .waddr     (sys_waddr),
      .wdata     (sys_wdata),
      .close     (sys_close)
  );

  ptd_enc_wqueue #(
      .WORD_ADDR_W(PAR_ADDR_W)
  ) u_par_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .low_valid (par_push_low),
      .low_addr  (par_low_addr),
      .low_data  (par_joined[CB_WORD-1:0]),
      .low_close (in_last && !par_spill),
      .high_valid(par_push_high),
      .high_addr (par_low_addr + 1'b1),
      .high_data (par_joined[WIDE_W-1:CB_WORD]),
      .we        (par_we),
      .waddr     (par_waddr),
      .wdata     (par_wdata),
      .close     (par_close)
  );

  // ===========================================================================
  // RAMs
  // ===========================================================================
  ptd_ram_1r1w #(
      .WIDTH(CB_WORD),
      .DEPTH(SYS_DEPTH)
  ) u_sys (
      .clk  (clk),
      .we   (sys_we),
      .waddr(sys_waddr),
      .wdata(sys_wdata),
      .re   (sys_re),
      .raddr(sys_raddr),
      .rdata(sys_rdata)
  );

  ptd_ram_1r1w #(
      .WIDTH(CB_WORD),
      .DEPTH(PAR_DEPTH)
  ) u_par (
      .clk  (clk),
      .we   (par_we),
      .waddr(par_waddr),
      .wdata(par_wdata),
      .re   (par_re),
      .raddr(par_raddr),
      .rdata(par_rdata)
  );

endmodule
