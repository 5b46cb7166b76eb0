// =============================================================================
// ptd_enc_tb_mem.sv : memory behind the encoder's DMA client ports
// =============================================================================

// Each port takes one transfer at a time, as the DMA clients do. A read that
// touches a faulty beat returns some good beats and then the error beat; a
// write takes every beat and then returns the error.
module ptd_enc_tb_mem
  import ptd_pkg::*;
  import ptd_enc_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptd_dma_rd_if.dma rd,
    ptd_dma_wr_if.dma wr
);

  typedef enum int {
    PORT_IDLE,
    PORT_WAIT,
    PORT_DATA,
    PORT_RESP
  } port_state_e;

  // ===========================================================================
  // Read port
  // ===========================================================================
  port_state_e       rd_state;
  u64                rd_addr;
  int unsigned       rd_len;
  int unsigned       rd_beats;
  int unsigned       rd_good;
  int unsigned       rd_beat;
  int unsigned       rd_wait;
  logic        [1:0] rd_fault;

  function automatic beat_t read_beat(u64 addr);
    beat_t beat;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat[lane*8+:8] = peek(addr + u64'(lane));
    end
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state      <= PORT_IDLE;
      rd.req_ready  <= 1'b0;
      rd.data_valid <= 1'b0;
      rd.data_last  <= 1'b0;
      rd.data_err   <= 1'b0;
      rd.data_resp  <= RESP_OKAY;
      rd.data_bytes <= '0;
      rd.data       <= '0;
    end else begin
      unique case (rd_state)
        PORT_IDLE: begin
          if (rd.req_valid && rd.req_ready) begin
            rd_addr  = u64'(rd.req_addr);
            rd_len   = int'(rd.req_len);
            rd_beats = (rd_len + BEAT_BYTES - 1) / BEAT_BYTES;
            rd_fault = fault_resp(1'b0, rd_addr, u64'(rd_len));
            rd_good  = (rd_fault == RESP_OKAY) ? rd_beats : pick(0, rd_beats - 1);
            rd_beat  = 0;
            rd_wait  = pick(latency_min, latency_max);
            rd_state <= PORT_WAIT;
            rd.req_ready <= 1'b0;
          end else begin
            rd.req_ready <= chance(ready_pct);
          end
        end
        PORT_WAIT: begin
          if (rd_wait <= 1) rd_state <= PORT_DATA;
          else rd_wait--;
        end
        PORT_DATA: begin
          if (rd.data_valid && rd.data_ready) begin
            if (rd.data_last) begin
              rd_state      <= PORT_IDLE;
              rd.data_valid <= 1'b0;
            end else begin
              rd_beat++;
            end
          end
          if (!(rd.data_valid && rd.data_ready && rd.data_last)
              && (!rd.data_valid || rd.data_ready)) begin
            if (chance(100 - gap_pct / 2)) begin
              rd.data_valid <= 1'b1;
              if (rd_beat < rd_good) begin
                rd.data <= read_beat(rd_addr + u64'(rd_beat * BEAT_BYTES));
                rd.data_last <= rd_beat + 1 == rd_beats;
                rd.data_bytes <= (rd_beat + 1 == rd_beats)
                               ? (BEAT_OFS_W + 1)'(rd_len - rd_beat * BEAT_BYTES)
                               : (BEAT_OFS_W + 1)'(BEAT_BYTES);
                rd.data_err <= 1'b0;
                rd.data_resp <= RESP_OKAY;
              end else begin
                rd.data       <= '0;
                rd.data_last  <= 1'b1;
                rd.data_bytes <= '0;
                rd.data_err   <= 1'b1;
                rd.data_resp  <= rd_fault;
              end
            end else begin
              rd.data_valid <= 1'b0;
            end
          end
        end
        default: rd_state <= PORT_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Write port
  // ===========================================================================
  port_state_e       wr_state;
  u64                wr_addr;
  int unsigned       wr_len;
  int unsigned       wr_beats;
  int unsigned       wr_beat;
  int unsigned       wr_wait;
  logic        [1:0] wr_fault;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_state      <= PORT_IDLE;
      wr.req_ready  <= 1'b0;
      wr.data_ready <= 1'b0;
      wr.rsp_valid  <= 1'b0;
      wr.rsp_err    <= 1'b0;
      wr.rsp_resp   <= RESP_OKAY;
    end else begin
      unique case (wr_state)
        PORT_IDLE: begin
          if (wr.req_valid && wr.req_ready) begin
            wr_addr = u64'(wr.req_addr);
            wr_len = int'(wr.req_len);
            wr_beats = (wr_len + BEAT_BYTES - 1) / BEAT_BYTES;
            wr_fault = fault_resp(1'b1, wr_addr, u64'(wr_len));
            wr_beat = 0;
            write_count[wr_addr] = write_count.exists(wr_addr) ? write_count[wr_addr] + 1 : 1;
            wr_state     <= PORT_DATA;
            wr.req_ready <= 1'b0;
          end else begin
            wr.req_ready <= chance(ready_pct);
          end
        end
        PORT_DATA: begin
          if (wr.data_valid && wr.data_ready) begin
            for (int lane = 0; lane < BEAT_BYTES; lane++) begin
              if (wr_beat * BEAT_BYTES + lane < wr_len) begin
                memory[wr_addr+u64'(wr_beat*BEAT_BYTES)+u64'(lane)] = wr.data[lane*8+:8];
              end
            end
            if (wr.data_last != (wr_beat + 1 == wr_beats)) begin
              $error("FAIL: data_last on beat %0d of %0d at %h", wr_beat, wr_beats, wr_addr);
            end
            wr_beat++;
            if (wr_beat == wr_beats) begin
              wr_wait = pick(latency_min, latency_max);
              wr_state      <= PORT_RESP;
              wr.data_ready <= 1'b0;
            end else begin
              wr.data_ready <= chance(ready_pct);
            end
          end else begin
            wr.data_ready <= chance(ready_pct);
          end
        end
        PORT_RESP: begin
          if (wr.rsp_valid && wr.rsp_ready) begin
            write_done[wr_addr] = 1;
            wr.rsp_valid <= 1'b0;
            wr_state     <= PORT_IDLE;
          end else if (!wr.rsp_valid) begin
            if (wr_wait <= 1) begin
              wr.rsp_valid <= 1'b1;
              wr.rsp_err   <= wr_fault != RESP_OKAY;
              wr.rsp_resp  <= wr_fault;
            end else begin
              wr_wait--;
            end
          end
        end
        default: wr_state <= PORT_IDLE;
      endcase
    end
  end

endmodule
