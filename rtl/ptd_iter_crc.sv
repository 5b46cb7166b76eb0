// =============================================================================
// ptd_iter_crc.sv : CRC check of one hard-decision set
// =============================================================================

module ptd_iter_crc
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job, at the switch
    input logic                 setup,
    input logic [CRC_LEN_W-1:0] crc_len,
    input logic [    CRC_W-1:0] crc_poly,
    input k_t                   k,

    // Check of one set
    input  logic start,
    input  logic set,
    output logic busy,
    output logic done,
    output logic pass,

    ptd_hd_rd_if.reader hd_rd
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_CNT_W = 7;
  localparam int unsigned FILL_STEPS = 8;
  localparam int unsigned FILL_CYCLES = WORD_W / FILL_STEPS;
  localparam int unsigned FILL_CNT_W = $clog2(FILL_CYCLES);
  localparam int unsigned REG_COLUMN = WORD_W - CRC_W;

  typedef logic [CRC_W-1:0] crc_t;

  // The register is kept left-aligned, so its top bit is always bit 23 and the
  // unused low bits stay zero for any length.
  crc_t                  poly_aligned;
  logic [WORD_CNT_W-1:0] words;
  logic [           2:0] pad_bytes;

  // column[k] is the register after k + 1 zero steps from a single one in the
  // top bit. The 64-bit update is then an XOR of columns.
  crc_t [    WORD_W-1:0] column;
  logic                  filling;
  logic [FILL_CNT_W-1:0] fill_count;
  logic                  table_ready;

  logic                  armed;
  logic                  reading;
  logic                  check_set;
  logic [WORD_CNT_W-1:0] read_word;
  logic                  data_valid;
  logic                  data_last;
  logic                  word_valid;
  logic                  word_last;
  logic [    WORD_W-1:0] word_q;
  logic [    WORD_W-1:0] prev_word;
  crc_t                  remainder;
  crc_t                  remainder_next;
  logic [    WORD_W-1:0] aligned;

  function automatic crc_t shift_step(input crc_t value, input crc_t poly);
    return {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? poly : '0);
  endfunction

  // ===========================================================================
  // Job set-up
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (setup) begin
      poly_aligned <= crc_poly << (5'(CRC_W) - crc_len);
      words        <= WORD_CNT_W'((14'(k) + 14'(WORD_W - 1)) >> 6);
      pad_bytes    <= 3'd0 - k[5:3];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling     <= 1'b0;
      fill_count  <= '0;
      table_ready <= 1'b0;
    end else if (setup) begin
      filling     <= 1'b1;
      fill_count  <= '0;
      table_ready <= 1'b0;
    end else if (filling) begin
      fill_count <= fill_count + 1'b1;
      if (fill_count == FILL_CNT_W'(FILL_CYCLES - 1)) begin
        filling     <= 1'b0;
        table_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (filling) begin
      crc_t value;
      value = (fill_count == '0) ? crc_t'(1) << (CRC_W - 1) : column[WORD_W-1];
      for (int i = 0; i < WORD_W - FILL_STEPS; i++) begin
        column[i] <= column[i+FILL_STEPS];
      end
      for (int i = 0; i < FILL_STEPS; i++) begin
        value = shift_step(value, poly_aligned);
        column[WORD_W-FILL_STEPS+i] <= value;
      end
    end
  end

  // ===========================================================================
  // Word reads
  // ===========================================================================
  assign hd_rd.re   = reading;
  assign hd_rd.set  = check_set;
  assign hd_rd.word = read_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed      <= 1'b0;
      reading    <= 1'b0;
      check_set  <= 1'b0;
      read_word  <= '0;
      data_valid <= 1'b0;
      data_last  <= 1'b0;
      word_valid <= 1'b0;
      word_last  <= 1'b0;
    end else begin
      if (start) begin
        armed     <= 1'b1;
        check_set <= set;
      end else if (armed && table_ready) begin
        armed     <= 1'b0;
        reading   <= 1'b1;
        read_word <= '0;
      end else if (reading) begin
        read_word <= read_word + 1'b1;
        if (read_word == words - 1'b1) reading <= 1'b0;
      end
      data_valid <= reading;
      data_last  <= reading && (read_word == words - 1'b1);
      word_valid <= data_valid;
      word_last  <= data_last;
    end
  end

  // ===========================================================================
  // Update
  // ===========================================================================
  // K is padded at the front with zeros up to whole words, which leaves a
  // register that starts at zero unchanged.
  always_comb begin
    logic [2*WORD_W-1:0] joined;
    joined = {word_q, prev_word};
    aligned = WORD_W'(joined >> (WORD_W - 8 * 32'(pad_bytes)));

    remainder_next = '0;
    for (int j = 0; j < CRC_W; j++) begin
      if (remainder[j]) remainder_next = remainder_next ^ column[REG_COLUMN+j];
    end
    for (int i = 0; i < WORD_W; i++) begin
      if (aligned[i]) remainder_next = remainder_next ^ column[WORD_W-1-i];
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) word_q <= hd_rd.data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder <= '0;
      prev_word <= '0;
      done      <= 1'b0;
      pass      <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        remainder <= '0;
        prev_word <= '0;
      end else if (word_valid) begin
        remainder <= remainder_next;
        prev_word <= word_q;
        if (word_last) begin
          done <= 1'b1;
          pass <= (remainder_next == '0);
        end
      end
    end
  end

  assign busy = armed || reading || data_valid || word_valid;

endmodule
