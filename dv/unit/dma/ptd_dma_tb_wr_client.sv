// =============================================================================
// ptd_dma_tb_wr_client.sv : DMA write client model and memory checker
// =============================================================================

module ptd_dma_tb_wr_client
  import ptd_pkg::*;
  import ptd_dma_tb_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input logic clk,
    input logic rst_n,
    ptd_dma_wr_if.client port
);

  localparam int unsigned GUARD = 2 * BEAT_BYTES;

  typedef enum int {
    IDLE,
    REQUEST,
    SEND,
    RESPOND
  } state_e;

  state_e       state;
  xfer_t        job;
  byte unsigned payload  [];
  byte unsigned original [];
  int unsigned  beats;
  int unsigned  sent;
  bit           in_reset;

  // Payload bytes always differ from what memory holds, so a lost write shows
  task automatic present(input xfer_t queued);
    job      = queued;
    beats    = (queued.len + BEAT_BYTES - 1) / BEAT_BYTES;
    sent     = 0;
    payload  = new[queued.len];
    original = new[queued.len + 2 * GUARD];
    foreach (original[i]) begin
      original[i] = peek(queued.addr - u64'(GUARD) + u64'(i));
    end
    foreach (payload[i]) begin
      payload[i] = byte'($urandom());
      if (payload[i] == original[GUARD+i]) begin
        payload[i] = ~payload[i];
      end
    end
    open_low[CLIENT] = queued.addr;
    open_high[CLIENT] = queued.addr + u64'(queued.len);
    open_write[CLIENT] = 1'b1;
    wr_active[CLIENT] = 1'b1;
    state = REQUEST;
    port.req_valid <= 1'b1;
    port.req_addr  <= addr_t'(queued.addr);
    port.req_len   <= dma_len_t'(queued.len);

    // Sometimes offer the first beat together with the request
    if (chance(30)) begin
      port.data_valid <= 1'b1;
      port.data       <= beat_data(0);
      port.data_last  <= (beats == 1);
    end
  endtask

  // Lanes past the end carry junk that must never reach memory
  function automatic beat_t beat_data(int unsigned index);
    beat_t beat;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      int unsigned offset;
      offset = index * BEAT_BYTES + lane;
      beat[lane*8+:8] = (offset < job.len) ? payload[offset] : byte'($urandom());
    end
    return beat;
  endfunction

  task automatic offer_beat();
    port.data_valid <= chance(job.ready_pct);
    port.data       <= beat_data(sent);
    port.data_last  <= (sent + 1 == beats);
  endtask

  task automatic check_memory();
    string name;
    bit    failed;
    name   = $sformatf("write client %0d job %h+%0d", CLIENT, job.addr, job.len);
    failed = 1'b0;

    // Response
    if (port.rsp_err != (job.expect_resp != RESP_OKAY)) begin
      fail($sformatf("%s: err=%0d, expected code %0d", name, port.rsp_err, job.expect_resp));
    end else if (port.rsp_err && port.rsp_resp != job.expect_resp) begin
      fail($sformatf("%s: error code %0d, expected %0d", name, port.rsp_resp, job.expect_resp));
    end

    // Bytes inside the transfer
    for (int i = 0; i < job.len && !failed; i++) begin
      byte unsigned now;
      now = peek(job.addr + u64'(i));
      if (port.rsp_err ? (now != payload[i] && now != original[GUARD+i]) : (now != payload[i])) begin
        fail($sformatf(
             "%s: byte %0d is %h, wrote %h, was %h", name, i, now, payload[i], original[GUARD+i]));
        failed = 1'b1;
      end
    end

    // Guard bytes on both sides
    for (int i = 0; i < GUARD && !failed; i++) begin
      if (peek(
              job.addr - u64'(GUARD) + u64'(i)
          ) != original[i] || peek(
              job.addr + u64'(job.len) + u64'(i)
          ) != original[GUARD+job.len+i]) begin
        fail($sformatf("%s: guard byte %0d changed", name, i));
        failed = 1'b1;
      end
    end

    if (port.rsp_err) begin
      wr_failed++;
    end else begin
      range_t range;
      range.addr = job.addr;
      range.len  = job.len;
      written.push_back(range);
      wr_bytes += job.len;
    end
  endtask

  task automatic finish();
    state              = IDLE;
    wr_active[CLIENT]  = 1'b0;
    open_write[CLIENT] = 1'b0;
    wr_done[CLIENT]++;
    port.rsp_ready <= 1'b0;
    if (job.expect_resp != RESP_OKAY) begin
      drop_windows(beat_floor(job.addr), beat_ceil(job.addr + u64'(job.len)));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // Reset abandons the transfer in flight
      if (!in_reset) begin
        if (state != IDLE) begin
          drop_windows(beat_floor(job.addr), beat_ceil(job.addr + u64'(job.len)));
        end
        state              = IDLE;
        wr_active[CLIENT]  = 1'b0;
        open_write[CLIENT] = 1'b0;
        in_reset           = 1'b1;
        port.req_valid  <= 1'b0;
        port.data_valid <= 1'b0;
        port.rsp_ready  <= 1'b0;
      end
      if (hold_in_reset && state == IDLE && wr_jobs[CLIENT].size() != 0) begin
        present(wr_jobs[CLIENT].pop_front());
      end
    end else begin
      in_reset = 1'b0;
      case (state)
        IDLE: begin
          if (wr_jobs[CLIENT].size() != 0) begin
            present(wr_jobs[CLIENT].pop_front());
          end
        end
        REQUEST: begin
          if (port.req_valid && port.req_ready) begin
            wr_accept_cycle[CLIENT] = cycle;
            state = SEND;
            port.req_valid <= 1'b0;
            if (!port.data_valid) begin
              offer_beat();
            end
          end
        end
        SEND: begin
          if (port.data_valid && port.data_ready) begin
            sent++;
            if (sent == beats) begin
              state = RESPOND;
              port.data_valid <= 1'b0;
              port.rsp_ready  <= chance(job.ready_pct);
            end else begin
              offer_beat();
            end
          end else if (!port.data_valid) begin
            offer_beat();
          end
        end
        RESPOND: begin
          if (port.rsp_valid && port.rsp_ready) begin
            check_memory();
            finish();
          end else begin
            port.rsp_ready <= chance(job.ready_pct);
          end
        end
        default: state = IDLE;
      endcase
    end
  end

endmodule
