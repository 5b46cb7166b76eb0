// =============================================================================
// ptd_derm_wb.sv : HARQ write-back from the channel store
// =============================================================================

module ptd_derm_wb
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control
    input  logic                start,
    input  addr_t               harq_addr,
    input  ncb_t                ncb,
    input  logic  [TWO_M_W-1:0] two_m,
    output logic                done,
    output logic                err,
    output logic  [        1:0] resp,

    // chunks from the walk
    input  logic                    chunk_valid,
    output logic                    chunk_advance,
    input  region_e                 chunk_region,
    input  logic    [    LEN_W-1:0] chunk_len,
    input  logic                    chunk_upper,
    input  logic                    chunk_unit_last,
    input  logic    [CH_BANK_W-1:0] chunk_bank,
    input  logic    [   SLOT_W-1:0] chunk_slot,

    // channel-store read-back
    output logic                   re,
    output logic   [CH_BANK_W-1:0] rbank,
    output logic   [ CH_ROW_W-1:0] rrow,
    input  lanes_t                 rdata,
    input  tail_t                  tail,

    ptd_dma_wr_if.client harq_wr
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned CAP = SLOTS * BEAT_BYTES;
  localparam int unsigned COUNT_W = $clog2(CAP) + 1;

  typedef enum logic [1:0] {
    WB_IDLE,
    WB_REQ,
    WB_RUN
  } wb_state_e;

  typedef enum logic [1:0] {
    READ_NONE,
    READ_SYS,
    READ_P1,
    READ_P2
  } read_kind_e;

  wb_state_e state_q;
  logic rsp_seen_q;
  logic err_q;
  logic [1:0] resp_q;
  ncb_t remaining_q;

  // ===========================================================================
  // Row reads
  // ===========================================================================
  // The two rows of a parity unit are read on consecutive cycles. A short
  // unit has one chunk, so its second row gets a read cycle of its own.
  logic extra_q;
  logic forced_q;
  logic [CH_BANK_W-1:0] extra_bank_q;
  logic [SLOT_W-1:0] extra_slot_q;
  logic e1_valid_q;
  logic e2_valid_q;
  region_e e1_region_q;
  region_e e2_region_q;
  logic e1_upper_q;
  logic e2_upper_q;
  logic [LEN_W-1:0] e1_len_q;
  logic [LEN_W-1:0] e2_len_q;
  read_kind_e last_read_q;
  read_kind_e read_kind;
  lanes_t sys_q;
  lanes_t p1_q;
  lanes_t p2_q;
  logic credit_ok;
  logic [COUNT_W-1:0] pack_avail;
  logic [COUNT_W+1:0] reserved;

  assign reserved = (COUNT_W + 2)'(pack_avail) +
      (COUNT_W + 2)'(BEAT_BYTES) * ((COUNT_W + 2)'(e1_valid_q) + (COUNT_W + 2)'(e2_valid_q) + 2);
  assign credit_ok = (reserved <= (COUNT_W + 2)'(CAP));
  assign chunk_advance = chunk_valid && !extra_q && (forced_q || credit_ok);

  always_comb begin
    re        = 1'b0;
    rbank     = chunk_bank;
    rrow      = row_of(FIELD_SYS, chunk_slot);
    read_kind = READ_NONE;
    if (extra_q) begin
      re        = 1'b1;
      rbank     = extra_bank_q;
      rrow      = row_of(FIELD_P2, extra_slot_q);
      read_kind = READ_P2;
    end else if (chunk_advance) begin
      unique case (chunk_region)
        REGION_SYS: begin
          re        = 1'b1;
          read_kind = READ_SYS;
        end
        REGION_PAR: begin
          re        = 1'b1;
          rrow      = row_of(chunk_upper ? FIELD_P2 : FIELD_P1, chunk_slot);
          read_kind = chunk_upper ? READ_P2 : READ_P1;
        end
        default: re = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == WB_IDLE) begin
      extra_q     <= 1'b0;
      forced_q    <= 1'b0;
      e1_valid_q  <= 1'b0;
      e2_valid_q  <= 1'b0;
      last_read_q <= READ_NONE;
    end else begin
      extra_q <= chunk_advance && chunk_region == REGION_PAR && !chunk_upper && chunk_unit_last;
      forced_q <= chunk_advance && chunk_region == REGION_PAR && !chunk_upper && !chunk_unit_last;
      e1_valid_q <= chunk_advance;
      e2_valid_q <= e1_valid_q;
      last_read_q <= read_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_advance) begin
      e1_region_q  <= chunk_region;
      e1_upper_q   <= chunk_upper;
      e1_len_q     <= chunk_len;
      extra_bank_q <= chunk_bank;
      extra_slot_q <= chunk_slot;
    end
    e2_region_q <= e1_region_q;
    e2_upper_q  <= e1_upper_q;
    e2_len_q    <= e1_len_q;
    unique case (last_read_q)
      READ_SYS: sys_q <= rdata;
      READ_P1:  p1_q <= rdata;
      READ_P2:  p2_q <= rdata;
      default:  ;
    endcase
  end

  // ===========================================================================
  // Chunk bytes in circular-buffer order
  // ===========================================================================
  beat_t emit_bytes;
  logic [BEAT_OFS_W:0] emit_len;

  always_comb begin
    emit_bytes = '0;
    emit_len   = e2_len_q;
    unique case (e2_region_q)
      REGION_SYS: emit_bytes = sys_q;
      REGION_PAR: begin
        for (int i = 0; i < HALF_ROW; i++) begin
          if (e2_upper_q) begin
            emit_bytes[16*i+:8]   = p1_q[HALF_ROW+i];
            emit_bytes[16*i+8+:8] = p2_q[HALF_ROW+i];
          end else begin
            emit_bytes[16*i+:8]   = p1_q[i];
            emit_bytes[16*i+8+:8] = rdata[i];
          end
        end
      end
      REGION_TSYS: begin
        for (int i = 0; i < TAIL_LLRS / 2; i++) begin
          emit_bytes[8*i+:8] = tail[i];
        end
      end
      default: begin
        for (int i = 0; i < TAIL_LLRS / 2; i++) begin
          if (i + int'(two_m) < TAIL_LLRS) begin
            emit_bytes[8*i+:8] = tail[i+int'(two_m)];
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Packer
  // ===========================================================================
  beat_t pack_window;
  logic pack_ready;
  logic [BEAT_OFS_W:0] beat_len;
  logic beat_last;
  logic load;
  logic skid_valid_q;

  assign beat_len = (remaining_q > NCB_W'(BEAT_BYTES)) ? (BEAT_OFS_W + 1)'(BEAT_BYTES) :
      (BEAT_OFS_W + 1)'(remaining_q);
  assign beat_last = (remaining_q <= NCB_W'(BEAT_BYTES));

  // A beat leaves the packer whenever the skid register is empty, which keeps
  // data_ready off the packer pointers and the window.
  assign load = (state_q == WB_RUN) && (remaining_q != '0) && !skid_valid_q &&
      (pack_avail >= COUNT_W'(beat_len));

  ptd_derm_bytes #(
      .SLOTS(SLOTS)
  ) u_pack (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (start),
      .in_valid(e2_valid_q),
      .in_ready(pack_ready),
      .in_data (emit_bytes),
      .in_bytes(emit_len),
      .window  (pack_window),
      .avail   (pack_avail),
      .consume (load ? beat_len : '0)
  );

  // ===========================================================================
  // Output and skid registers
  // ===========================================================================
  // The port is driven from the output register. A beat loaded while the
  // client holds the output back waits in the skid register, and the output
  // takes it first once the client is ready.
  logic  out_valid_q;
  logic  out_last_q;
  beat_t out_data_q;
  logic  skid_last_q;
  beat_t skid_data_q;
  logic  out_free;
  logic  out_load;
  logic  skid_load;

  assign out_free  = !out_valid_q || harq_wr.data_ready;
  assign out_load  = out_free && (skid_valid_q || load);
  assign skid_load = !out_free && load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_last_q  <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q  <= skid_valid_q || load;
        skid_valid_q <= 1'b0;
      end else if (load) begin
        skid_valid_q <= 1'b1;
      end
      if (out_load) begin
        out_last_q <= skid_valid_q ? skid_last_q : beat_last;
      end
      if (skid_load) begin
        skid_last_q <= beat_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : pack_window;
    end
    if (skid_load) begin
      skid_data_q <= pack_window;
    end
  end

  // ===========================================================================
  // DMA write client
  // ===========================================================================
  // The client ports are driven from the byte count loaded at start rather
  // than from ncb, to keep the Ncb sum of the job off the DMA boundary.
  assign harq_wr.req_valid  = (state_q == WB_REQ);
  assign harq_wr.req_addr   = harq_addr;
  assign harq_wr.req_len    = dma_len_t'(remaining_q);
  assign harq_wr.data_valid = out_valid_q;
  assign harq_wr.data       = out_data_q;
  assign harq_wr.data_last  = out_last_q;
  assign harq_wr.rsp_ready  = (state_q == WB_RUN);

  // ===========================================================================
  // Transfer state
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= WB_IDLE;
      remaining_q <= '0;
      rsp_seen_q  <= 1'b0;
      err_q       <= 1'b0;
      resp_q      <= RESP_OKAY;
    end else begin
      unique case (state_q)
        WB_IDLE: begin
          if (start) begin
            state_q     <= WB_REQ;
            remaining_q <= ncb;
            rsp_seen_q  <= 1'b0;
            err_q       <= 1'b0;
            resp_q      <= RESP_OKAY;
          end
        end
        WB_REQ: begin
          if (harq_wr.req_ready) begin
            state_q <= WB_RUN;
          end
        end
        default: begin
          if (load) begin
            remaining_q <= remaining_q - NCB_W'(beat_len);
          end
          if (harq_wr.rsp_valid) begin
            rsp_seen_q <= 1'b1;
            err_q      <= harq_wr.rsp_err;
            resp_q     <= harq_wr.rsp_resp;
          end
          if (done) begin
            state_q <= WB_IDLE;
          end
        end
      endcase
    end
  end

  assign done = (state_q == WB_RUN) && (remaining_q == '0) && !out_valid_q && rsp_seen_q;
  assign err  = err_q;
  assign resp = resp_q;

endmodule
