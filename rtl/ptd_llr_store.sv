// =============================================================================
// ptd_llr_store.sv : ping-pong channel LLR store
// =============================================================================

module ptd_llr_store
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptd_llr_wr_if.store load,
    ptd_llr_rd_if.store decode
);

  localparam int unsigned HALVES = 2;

  // A half is busy from its loaded pulse to its release
  logic [HALVES-1:0] busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int h = 0; h < int'(HALVES); h++) begin
        if (load.loaded && load.half == 1'(h)) begin
          busy_q[h] <= 1'b1;
        end else if (decode.release_half && decode.half == 1'(h)) begin
          busy_q[h] <= 1'b0;
        end
      end
    end
  end

  assign load.free = ~busy_q;

  // ===========================================================================
  // Banks
  // ===========================================================================
  // The loader owns a free half and the decoder a busy one. Each macro takes
  // its address from the owner of its half. A copied row goes to both halves,
  // and a read-back names its own half.
  logic [HALVES-1:0][CH_BANKS-1:0][CH_DATA_W-1:0] bank_rdata;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar b = 0; b < CH_BANKS; b++) begin : g_bank
      logic load_write;
      logic load_read;
      logic ce;
      logic we;
      logic [CH_ROW_W-1:0] addr;

      assign load_write = !busy_q[h] && load.we && (load.half == 1'(h) || load.copy) &&
          load.bank == CH_BANK_W'(b);
      assign load_read = !busy_q[h] && load.re && load.rhalf == 1'(h) &&
          load.rbank == CH_BANK_W'(b);

      always_comb begin
        if (busy_q[h]) begin
          ce   = decode.re[b] && decode.half == 1'(h);
          we   = 1'b0;
          addr = decode.row[b];
        end else begin
          ce   = load_write || load_read;
          we   = load_write;
          addr = load_write ? load.row : load.rrow;
        end
      end

      ptd_ram_sp #(
          .WIDTH(CH_DATA_W),
          .DEPTH(CH_ROWS)
      ) u_ram (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(load.data),
          .rdata(bank_rdata[h][b])
      );
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic load_half_q;
  logic [CH_BANK_W-1:0] load_bank_q;
  logic decode_half_q;

  always_ff @(posedge clk) begin
    if (load.re) begin
      load_half_q <= load.rhalf;
      load_bank_q <= load.rbank;
    end
    if (decode.re != '0) begin
      decode_half_q <= decode.half;
    end
  end

  assign load.rdata = bank_rdata[load_half_q][load_bank_q];

  for (genvar b = 0; b < CH_BANKS; b++) begin : g_decode_data
    assign decode.data[b] = bank_rdata[decode_half_q][b];
  end

  // ===========================================================================
  // Tail LLRs
  // ===========================================================================
  logic [   HALVES-1:0][TAIL_LLRS-1:0][LLR_IN_W-1:0] tail_q;
  logic [TAIL_LLRS-1:0][ LLR_IN_W-1:0]               decode_tail_q;

  always_ff @(posedge clk) begin
    if (load.tail_we) begin
      tail_q[load.half] <= load.tail;
    end
  end

  // Registered to keep decode.half off the output paths, so the tail follows
  // a change of half one cycle late
  always_ff @(posedge clk) begin
    decode_tail_q <= tail_q[decode.half];
  end

  assign decode.tail = decode_tail_q;

endmodule
