// =============================================================================
// ptd_enc_tb_mem.sv : memory behind the encoder's DMA client ports
// =============================================================================

// Each port takes a new transfer while earlier ones are in flight, as the DMA
// clients do. Every transfer gets its own latency from its request, data and
// responses return in request order. A read that touches a faulty beat
// returns some good beats and then the error beat; a write takes every beat
// and then returns the error.
module ptd_enc_tb_mem
  import ptd_pkg::*;
  import ptd_enc_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptd_dma_rd_if.dma rd,
    ptd_dma_wr_if.dma wr
);

  localparam int unsigned IN_FLIGHT_MAX = 16;

  typedef struct {
    u64          addr;
    int unsigned len;
    int unsigned beats;
    int unsigned good;
    logic [1:0]  fault;
    u64          due;
  } transfer_t;

  // ===========================================================================
  // Read port
  // ===========================================================================
  transfer_t   rd_queue[$];
  int unsigned rd_beat;
  int unsigned rd_peak;

  function automatic beat_t read_beat(u64 addr);
    beat_t beat;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat[lane*8+:8] = peek(addr + u64'(lane));
    end
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_queue.delete();
      rd_beat = 0;
      rd_peak = 0;
      rd.req_ready  <= 1'b0;
      rd.data_valid <= 1'b0;
      rd.data_last  <= 1'b0;
      rd.data_err   <= 1'b0;
      rd.data_resp  <= RESP_OKAY;
      rd.data_bytes <= '0;
      rd.data       <= '0;
    end else begin
      // requests
      if (rd.req_valid && rd.req_ready) begin
        transfer_t t;
        t.addr  = u64'(rd.req_addr);
        t.len   = int'(rd.req_len);
        t.beats = (t.len + BEAT_BYTES - 1) / BEAT_BYTES;
        t.fault = fault_resp(1'b0, t.addr, u64'(t.len));
        t.good  = (t.fault == RESP_OKAY) ? t.beats : pick(0, t.beats - 1);
        t.due   = cycle + u64'(pick(latency_min, latency_max));
        rd_queue.push_back(t);
        if (rd_queue.size() > rd_peak) rd_peak = rd_queue.size();
      end
      rd.req_ready <= rd_queue.size() < IN_FLIGHT_MAX && chance(ready_pct);

      // data of the oldest transfer
      if (rd.data_valid && rd.data_ready) begin
        if (rd.data_last) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end
      if (!rd.data_valid || rd.data_ready) begin
        if (rd_queue.size() != 0 && cycle >= rd_queue[0].due && chance(100 - gap_pct / 2)) begin
          transfer_t t;
          t = rd_queue[0];
          rd.data_valid <= 1'b1;
          if (rd_beat < t.good) begin
            rd.data <= read_beat(t.addr + u64'(rd_beat * BEAT_BYTES));
            rd.data_last <= rd_beat + 1 == t.beats;
            rd.data_bytes <= (rd_beat + 1 == t.beats)
                           ? (BEAT_OFS_W + 1)'(t.len - rd_beat * BEAT_BYTES)
                           : (BEAT_OFS_W + 1)'(BEAT_BYTES);
            rd.data_err <= 1'b0;
            rd.data_resp <= RESP_OKAY;
          end else begin
            rd.data       <= '0;
            rd.data_last  <= 1'b1;
            rd.data_bytes <= '0;
            rd.data_err   <= 1'b1;
            rd.data_resp  <= t.fault;
          end
        end else begin
          rd.data_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Write port
  // ===========================================================================
  transfer_t   wr_queue [$];
  transfer_t   rsp_queue[$];
  int unsigned wr_beat;
  int unsigned wr_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_queue.delete();
      rsp_queue.delete();
      wr_beat = 0;
      wr_peak = 0;
      wr.req_ready  <= 1'b0;
      wr.data_ready <= 1'b0;
      wr.rsp_valid  <= 1'b0;
      wr.rsp_err    <= 1'b0;
      wr.rsp_resp   <= RESP_OKAY;
    end else begin
      // requests
      if (wr.req_valid && wr.req_ready) begin
        transfer_t t;
        t.addr = u64'(wr.req_addr);
        t.len = int'(wr.req_len);
        t.beats = (t.len + BEAT_BYTES - 1) / BEAT_BYTES;
        t.fault = fault_resp(1'b1, t.addr, u64'(t.len));
        t.good = t.beats;
        t.due = 0;
        write_count[t.addr] = write_count.exists(t.addr) ? write_count[t.addr] + 1 : 1;
        wr_queue.push_back(t);
      end
      wr.req_ready <= wr_queue.size() + rsp_queue.size() < IN_FLIGHT_MAX && chance(wr_ready_pct);

      // data of the oldest transfer being filled
      if (wr.data_valid && wr.data_ready) begin
        if (wr_queue.size() == 0) begin
          $error("FAIL: write data without a request");
        end else begin
          transfer_t t;
          t = wr_queue[0];
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            if (wr_beat * BEAT_BYTES + lane < t.len) begin
              memory[t.addr+u64'(wr_beat*BEAT_BYTES)+u64'(lane)] = wr.data[lane*8+:8];
            end
          end
          if (wr.data_last != (wr_beat + 1 == t.beats)) begin
            $error("FAIL: data_last on beat %0d of %0d at %h", wr_beat, t.beats, t.addr);
          end
          wr_beat++;
          if (wr_beat == t.beats) begin
            t.due = cycle + u64'(pick(wr_latency_min, wr_latency_max));
            rsp_queue.push_back(t);
            void'(wr_queue.pop_front());
            wr_beat = 0;
            if (rsp_queue.size() > wr_peak) wr_peak = rsp_queue.size();
          end
        end
      end
      wr.data_ready <= wr_queue.size() != 0 && chance(wr_ready_pct);

      // responses in request order
      if (wr.rsp_valid && wr.rsp_ready) begin
        write_done[rsp_queue[0].addr] = 1;
        void'(rsp_queue.pop_front());
        wr.rsp_valid <= 1'b0;
      end else if (!wr.rsp_valid && rsp_queue.size() != 0 && cycle >= rsp_queue[0].due) begin
        wr.rsp_valid <= 1'b1;
        wr.rsp_err   <= rsp_queue[0].fault != RESP_OKAY;
        wr.rsp_resp  <= rsp_queue[0].fault;
      end
    end
  end

endmodule
