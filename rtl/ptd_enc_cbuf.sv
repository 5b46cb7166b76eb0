// =============================================================================
// ptd_enc_cbuf.sv : double-buffered circular buffer and its word assembly
// =============================================================================

// Word w of either RAM holds positions 64 w to 64 w + 63. The systematic RAM
// is valid below K + 2m and the parity RAM from K + 2m, whose words are
// counted from the one holding position K + 2m.
module ptd_enc_cbuf
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input logic                start,
    input logic                buffer,
    input logic [CB_OFS_W-1:0] boundary_ofs,
    input logic [         1:0] memory,

    // systematic bits, 16 or 8 per group
    input logic                 sys_valid,
    input logic                 sys_half,
    input logic [ENC_LANES-1:0] sys_bits,

    // interlaced parity, 32 or 16 per group
    input logic                   par_valid,
    input logic                   par_half,
    input logic [2*ENC_LANES-1:0] par_bits,

    // tails, then the last words are written
    input  logic                 tail_valid,
    input  logic [TAIL_BITS-1:0] tail_sys,
    input  logic [TAIL_BITS-1:0] tail_par,
    output logic                 flush_done,

    // rate matcher reads
    input  logic                      sys_re,
    input  logic     [SYS_ADDR_W-1:0] sys_raddr,
    output cb_word_t                  sys_rdata,
    input  logic                      par_re,
    input  logic     [PAR_ADDR_W-1:0] par_raddr,
    output cb_word_t                  par_rdata
);

  logic       job_buffer;
  logic [1:0] job_memory;

  always_ff @(posedge clk) begin
    if (start) begin
      job_buffer <= buffer;
      job_memory <= memory;
    end
  end

  // ===========================================================================
  // Systematic words
  // ===========================================================================
  logic     [   K_W-1:0] sys_pos;
  cb_word_t              sys_acc;
  cb_word_t              sys_next;
  logic                  sys_we;
  logic     [CB_OFS_W:0] sys_fill;

  always_comb begin
    sys_next = sys_acc;
    sys_fill = {1'b0, sys_pos[CB_OFS_W-1:0]};
    if (tail_valid) begin
      sys_next[sys_pos[CB_OFS_W-1:0]+:TAIL_BITS] = tail_sys;
    end else if (sys_valid) begin
      sys_next[sys_pos[CB_OFS_W-1:0]+:ENC_LANES] = sys_bits;
      sys_fill = sys_fill + (sys_half ? (CB_OFS_W + 1)'(HALF_LANES) : (CB_OFS_W + 1)'(ENC_LANES));
    end
  end

  assign sys_we = tail_valid || (sys_valid && sys_fill[CB_OFS_W]);

  always_ff @(posedge clk) begin
    if (start) begin
      sys_pos <= '0;
    end else if (sys_valid) begin
      sys_pos <= sys_pos + (sys_half ? K_W'(HALF_LANES) : K_W'(ENC_LANES));
    end
  end

  always_ff @(posedge clk) begin
    if (sys_valid || tail_valid) begin
      sys_acc <= sys_next;
    end
  end

  ptd_ram_1r1w #(
      .WIDTH(CB_WORD),
      .DEPTH(SYS_DEPTH)
  ) u_sys (
      .clk  (clk),
      .we   (sys_we),
      .waddr({job_buffer, sys_pos[K_W-1:CB_OFS_W]}),
      .wdata(sys_next),
      .re   (sys_re),
      .raddr(sys_raddr),
      .rdata(sys_rdata)
  );

  // ===========================================================================
  // Parity words
  // ===========================================================================
  logic     [  CB_OFS_W-1:0] par_ofs;
  logic     [PAR_WORD_W-1:0] par_word;
  logic     [ 2*CB_WORD-1:0] par_acc;
  logic     [ 2*CB_WORD-1:0] par_next;
  logic     [    CB_OFS_W:0] par_fill;
  logic                      par_carry;
  logic                      par_we;
  logic     [PAR_WORD_W-1:0] par_waddr;
  cb_word_t                  par_wdata;
  logic                      par_second;

  always_comb begin
    par_next = par_acc;
    par_fill = {1'b0, par_ofs};
    if (tail_valid) begin
      par_next[{1'b0, par_ofs}+:TAIL_BITS] = tail_par;
      par_fill = par_fill + (CB_OFS_W + 1)'({job_memory, 1'b0});
    end else if (par_valid) begin
      par_next[{1'b0, par_ofs}+:2*ENC_LANES] = par_bits;
      par_fill = par_fill + (par_half ? (CB_OFS_W + 1)'(ENC_LANES)
                                      : (CB_OFS_W + 1)'(2 * ENC_LANES));
    end
  end

  // A full word is written at once, and the tail can spill into one more
  assign par_carry = par_fill[CB_OFS_W] && par_fill[CB_OFS_W-1:0] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      par_second <= 1'b0;
      flush_done <= 1'b0;
    end else begin
      par_second <= tail_valid && par_carry;
      flush_done <= (tail_valid && !par_carry) || par_second;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      par_ofs  <= boundary_ofs;
      par_word <= '0;
    end else if (par_valid || tail_valid) begin
      par_ofs <= par_fill[CB_OFS_W-1:0];
      if (par_fill[CB_OFS_W]) begin
        par_word <= par_word + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (par_valid || tail_valid) begin
      par_acc <= par_fill[CB_OFS_W] ? {CB_WORD'(0), par_next[2*CB_WORD-1:CB_WORD]} : par_next;
    end
  end

  always_comb begin
    if (par_second) begin
      par_we    = 1'b1;
      par_waddr = par_word;
      par_wdata = par_acc[CB_WORD-1:0];
    end else begin
      par_we    = tail_valid || (par_valid && par_fill[CB_OFS_W]);
      par_waddr = par_word;
      par_wdata = par_next[CB_WORD-1:0];
    end
  end

  ptd_ram_1r1w #(
      .WIDTH(CB_WORD),
      .DEPTH(PAR_DEPTH)
  ) u_par (
      .clk  (clk),
      .we   (par_we),
      .waddr({job_buffer, par_waddr}),
      .wdata(par_wdata),
      .re   (par_re),
      .raddr(par_raddr),
      .rdata(par_rdata)
  );

endmodule
