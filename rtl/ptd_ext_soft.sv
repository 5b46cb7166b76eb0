// =============================================================================
// ptd_ext_soft.sv : soft-output sets with natural-order streaming
// =============================================================================

module ptd_ext_soft
  import ptd_pkg::*;
#(
    parameter int unsigned PAIR_W = K_W - 1
) (
    input logic clk,
    input logic rst_n,

    input logic [EXT_SUBBANKS-1:0]             wr_en,
    input logic [EXT_SUBBANKS-1:0][PAIR_W-1:0] wr_pair,
    input logic [EXT_SUBBANKS-1:0][SOFT_W-1:0] wr_soft,
    input logic                                wr_set,
    input logic [   EXT_BANKS-1:0][PAIR_W-1:0] bank_start,

    input k_t   [1:0]                            set_k,
    input logic [1:0][EXT_BANKS-1:0][PAIR_W-1:0] set_start,

    output logic                wr_busy,
           ptd_soft_rd_if.store soft_rd
);

  localparam int unsigned SETS = 2;
  localparam int unsigned ROW_PAIRS = 16;
  localparam int unsigned BYTE_IDX_W = $clog2(ROW_PAIRS);
  localparam int unsigned ROW_W = ROW_PAIRS * SOFT_W;
  // Rows start at a 16-pair boundary below the first pair of the slice
  localparam int unsigned ROWS = (ROW_PAIRS - 1 + EXT_ROWS - 1) / ROW_PAIRS + 1;
  localparam int unsigned RAM_ADDR_W = $clog2(ROWS);
  localparam int unsigned LINE_W = PAIR_W - BYTE_IDX_W;
  localparam int unsigned BANK_W = $clog2(EXT_BANKS);
  localparam int unsigned FIFO_DEPTH = 2;

  logic [SETS-1:0][EXT_SUBBANKS-1:0]                 ram_we;
  logic [SETS-1:0][EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] ram_waddr;
  logic [SETS-1:0][EXT_SUBBANKS-1:0][     ROW_W-1:0] ram_wdata;
  logic [SETS-1:0][EXT_SUBBANKS-1:0]                 ram_re;
  logic [SETS-1:0][EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] ram_raddr;
  logic [SETS-1:0][EXT_SUBBANKS-1:0][     ROW_W-1:0] ram_rdata;

  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar s = 0; s < EXT_SUBBANKS; s++) begin : g_bank
      ptd_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .we   (ram_we[set][s]),
          .waddr(ram_waddr[set][s]),
          .wdata(ram_wdata[set][s]),
          .re   (ram_re[set][s]),
          .raddr(ram_raddr[set][s]),
          .rdata(ram_rdata[set][s])
      );
    end
  end

  function automatic logic [LINE_W-1:0] line_of(input logic [LINE_W-1:0] pair_line,
                                                input logic [LINE_W-1:0] start_line);
    return pair_line - start_line;
  endfunction

  // ===========================================================================
  // Read-modify-write of single bytes
  // ===========================================================================
  // The RAMs have no byte mask, so each value reads its row and writes it back
  // a cycle later. A read in the cycle of the write to the same row gets the
  // old row, so the row just written is kept and used instead.
  logic [EXT_SUBBANKS-1:0]                 merge_valid;
  logic [EXT_SUBBANKS-1:0]                 merge_set;
  logic [EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] merge_row;
  logic [EXT_SUBBANKS-1:0][BYTE_IDX_W-1:0] merge_byte;
  logic [EXT_SUBBANKS-1:0][    SOFT_W-1:0] merge_value;
  logic [EXT_SUBBANKS-1:0][     ROW_W-1:0] merged;
  logic [EXT_SUBBANKS-1:0]                 last_valid;
  logic [EXT_SUBBANKS-1:0]                 last_set;
  logic [EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] last_row;
  logic [EXT_SUBBANKS-1:0][     ROW_W-1:0] last_data;
  logic [EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] wr_row;

  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      wr_row[s] = RAM_ADDR_W
          '(line_of(wr_pair[s][PAIR_W-1:BYTE_IDX_W], bank_start[s/2][PAIR_W-1:BYTE_IDX_W]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid <= '0;
      last_valid  <= '0;
    end else begin
      merge_valid <= wr_en;
      last_valid  <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      merge_set[s]   <= wr_set;
      merge_row[s]   <= wr_row[s];
      merge_byte[s]  <= wr_pair[s][BYTE_IDX_W-1:0];
      merge_value[s] <= wr_soft[s];
      last_set[s]    <= merge_set[s];
      last_row[s]    <= merge_row[s];
      last_data[s]   <= merged[s];
    end
  end

  always_comb begin
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      if (last_valid[s] && last_set[s] == merge_set[s] && last_row[s] == merge_row[s]) begin
        merged[s] = last_data[s];
      end else begin
        merged[s] = ram_rdata[merge_set[s]][s];
      end
      merged[s][merge_byte[s]*SOFT_W+:SOFT_W] = merge_value[s];
    end
  end

  assign wr_busy = merge_valid != '0;

  // ===========================================================================
  // Natural-order stream
  // ===========================================================================
  // Beat n carries pairs 16n to 16n + 15. Every bank reads the row holding its
  // part of them, both parities at once.
  localparam int unsigned BEAT_W = PAIR_W - BYTE_IDX_W;

  logic                                   stream_busy;
  logic                                   stream_set;
  logic  [    BEAT_W-1:0]                 issue_beat;
  logic  [    BEAT_W-1:0]                 last_beat;
  logic                                   issuing;
  logic                                   issue;
  logic                                   write_clash;
  logic  [ EXT_BANKS-1:0]                 bank_read;
  logic  [ EXT_BANKS-1:0][RAM_ADDR_W-1:0] bank_row;
  logic                                   ret_valid;
  logic  [    BEAT_W-1:0]                 ret_beat;
  logic                                   ret_set;
  logic  [ ROW_PAIRS-1:0][    BANK_W-1:0] ret_bank;
  logic  [ ROW_PAIRS-1:0]                 ret_in_block;
  beat_t                                  beat_data;

  beat_t                                  fifo_data    [FIFO_DEPTH];
  logic  [FIFO_DEPTH-1:0]                 fifo_last;
  logic                                   fifo_wr_ptr;
  logic                                   fifo_rd_ptr;
  logic  [           1:0]                 fifo_count;
  logic                                   fifo_pop;

  assign issuing = stream_busy && issue_beat <= last_beat;
  // Iteration control keeps writes out of the streamed set. A clash would only
  // delay the stream.
  assign write_clash = (wr_en != '0) && wr_set == stream_set;
  assign fifo_pop = soft_rd.valid && soft_rd.ready;
  assign issue = issuing && !write_clash &&
      (int'(fifo_count) + int'(ret_valid) - int'(fifo_pop)) < FIFO_DEPTH;

  always_comb begin
    for (int b = 0; b < EXT_BANKS; b++) begin
      logic [LINE_W-1:0] line;
      line         = LINE_W'(issue_beat) - set_start[stream_set][b][PAIR_W-1:BYTE_IDX_W];
      bank_read[b] = line < LINE_W'(ROWS);
      bank_row[b]  = RAM_ADDR_W'(line);
    end
  end

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int s = 0; s < EXT_SUBBANKS; s++) begin
        ram_we[set][s]    = merge_valid[s] && merge_set[s] == set[0];
        ram_waddr[set][s] = merge_row[s];
        ram_wdata[set][s] = merged[s];
        if (wr_en[s] && wr_set == set[0]) begin
          ram_re[set][s]    = 1'b1;
          ram_raddr[set][s] = wr_row[s];
        end else begin
          ram_re[set][s]    = issue && stream_set == set[0] && bank_read[s/2];
          ram_raddr[set][s] = bank_row[s/2];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_busy <= 1'b0;
      stream_set  <= 1'b0;
      issue_beat  <= '0;
      last_beat   <= '0;
    end else if (soft_rd.start && !stream_busy) begin
      stream_busy <= 1'b1;
      stream_set  <= soft_rd.set;
      issue_beat  <= '0;
      last_beat   <= BEAT_W'((set_k[soft_rd.set] + k_t'(2 * ROW_PAIRS - 1)) >> 5) - 1'b1;
    end else begin
      if (issue) issue_beat <= issue_beat + 1'b1;
      if (fifo_pop && soft_rd.last) stream_busy <= 1'b0;
    end
  end

  // Bank of each pair, decided at issue and used when the rows return
  logic [ROW_PAIRS-1:0][BANK_W-1:0] issue_bank;
  logic [ROW_PAIRS-1:0]             issue_in_block;

  always_comb begin
    for (int i = 0; i < ROW_PAIRS; i++) begin
      logic [PAIR_W-1:0] pair;
      pair          = {issue_beat, BYTE_IDX_W'(i)};
      issue_bank[i] = '0;
      for (int b = 1; b < EXT_BANKS; b++) begin
        if (pair >= set_start[stream_set][b]) issue_bank[i] = BANK_W'(b);
      end
      issue_in_block[i] = pair < set_k[stream_set][K_W-1:1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
    end else begin
      ret_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ret_beat     <= issue_beat;
      ret_set      <= stream_set;
      ret_bank     <= issue_bank;
      ret_in_block <= issue_in_block;
    end
  end

  always_comb begin
    beat_data = '0;
    for (int i = 0; i < ROW_PAIRS; i++) begin
      for (int parity = 0; parity < 2; parity++) begin
        if (ret_in_block[i]) begin
          beat_data[(2*i+parity)*SOFT_W+:SOFT_W] =
              ram_rdata[ret_set][2*ret_bank[i]+parity][i*SOFT_W+:SOFT_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !stream_busy) begin
      fifo_wr_ptr <= 1'b0;
      fifo_rd_ptr <= 1'b0;
      fifo_count  <= '0;
    end else begin
      if (ret_valid) fifo_wr_ptr <= !fifo_wr_ptr;
      if (fifo_pop) fifo_rd_ptr <= !fifo_rd_ptr;
      fifo_count <= fifo_count + 2'(ret_valid) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid) begin
      fifo_data[fifo_wr_ptr] <= beat_data;
      fifo_last[fifo_wr_ptr] <= ret_beat == last_beat;
    end
  end

  assign soft_rd.busy  = stream_busy;
  assign soft_rd.valid = fifo_count != '0;
  assign soft_rd.data  = fifo_data[fifo_rd_ptr];
  assign soft_rd.last  = fifo_last[fifo_rd_ptr];

endmodule
