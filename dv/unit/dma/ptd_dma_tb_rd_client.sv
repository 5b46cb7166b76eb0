// =============================================================================
// ptd_dma_tb_rd_client.sv : DMA read client model and data checker
// =============================================================================

module ptd_dma_tb_rd_client
  import ptd_pkg::*;
  import ptd_dma_tb_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input logic clk,
    input logic rst_n,
    ptd_dma_rd_if.client port
);

  typedef enum int {
    IDLE,
    REQUEST,
    RECEIVE
  } state_e;

  state_e      state;
  xfer_t       job;
  int unsigned got;
  bit          in_reset;

  task automatic present(input xfer_t queued);
    job               = queued;
    got               = 0;
    state             = REQUEST;
    rd_active[CLIENT] = 1'b1;
    port.req_valid <= 1'b1;
    port.req_addr  <= addr_t'(queued.addr);
    port.req_len   <= dma_len_t'(queued.len);
  endtask

  task automatic finish();
    state             = IDLE;
    rd_active[CLIENT] = 1'b0;
    rd_done[CLIENT]++;
    port.data_ready <= 1'b0;
    if (job.expect_resp != RESP_OKAY) begin
      drop_windows(beat_floor(job.addr), beat_ceil(job.addr + u64'(job.len)));
    end
  endtask

  task automatic check_beat();
    int unsigned bytes;
    int unsigned expect_bytes;
    string       name;
    name = $sformatf("read client %0d job %h+%0d", CLIENT, job.addr, job.len);

    // Error beat
    if (port.data_err) begin
      if (job.expect_resp == RESP_OKAY) begin
        fail($sformatf("%s: unexpected error %0d after %0d bytes", name, port.data_resp, got));
      end else if (port.data_resp != job.expect_resp) begin
        fail($sformatf("%s: error code %0d, expected %0d", name, port.data_resp, job.expect_resp));
      end
      if (!port.data_last) begin
        fail($sformatf("%s: error beat without last", name));
      end
      rd_failed++;
      finish();
      return;
    end

    // Data beat
    bytes        = int'(port.data_bytes);
    expect_bytes = (job.len - got < BEAT_BYTES) ? job.len - got : BEAT_BYTES;
    if (bytes != expect_bytes) begin
      fail($sformatf("%s: beat of %0d bytes at %0d, expected %0d", name, bytes, got, expect_bytes));
    end
    if (port.data_last != (got + bytes >= job.len)) begin
      fail($sformatf("%s: last=%0d at byte %0d", name, port.data_last, got + bytes));
    end
    if (job.expect_resp != RESP_OKAY && u64'(got) + u64'(bytes) > job.ok_bytes) begin
      fail($sformatf("%s: delivered byte %0d from an erroring beat", name, got + bytes - 1));
    end
    for (int lane = 0; lane < bytes && lane < BEAT_BYTES; lane++) begin
      byte unsigned expected;
      expected = peek(job.addr + u64'(got) + u64'(lane));
      if (port.data[lane*8+:8] != expected) begin
        fail($sformatf(
             "%s: byte %0d is %h, expected %h", name, got + lane, port.data[lane*8+:8], expected));
        break;
      end
    end
    if (rd_beats[CLIENT] == 0) begin
      rd_first_cycle[CLIENT] = cycle;
    end
    rd_last_cycle[CLIENT] = cycle;
    rd_beats[CLIENT]++;
    got += bytes;
    rd_bytes += bytes;
    if (port.data_last) begin
      if (job.expect_resp != RESP_OKAY) begin
        fail($sformatf("%s: completed although error %0d was expected", name, job.expect_resp));
      end
      finish();
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // Reset abandons the transfer in flight
      if (!in_reset) begin
        if (state != IDLE) begin
          drop_windows(beat_floor(job.addr), beat_ceil(job.addr + u64'(job.len)));
        end
        state             = IDLE;
        rd_active[CLIENT] = 1'b0;
        in_reset          = 1'b1;
        port.req_valid  <= 1'b0;
        port.data_ready <= 1'b0;
      end
      if (hold_in_reset && state == IDLE && rd_jobs[CLIENT].size() != 0) begin
        present(rd_jobs[CLIENT].pop_front());
      end
    end else begin
      in_reset = 1'b0;
      case (state)
        IDLE: begin
          if (rd_jobs[CLIENT].size() != 0) begin
            present(rd_jobs[CLIENT].pop_front());
          end
        end
        REQUEST: begin
          if (port.req_valid && port.req_ready) begin
            rd_accept_cycle[CLIENT] = cycle;
            rd_beats[CLIENT] = 0;
            state = RECEIVE;
            port.req_valid  <= 1'b0;
            port.data_ready <= chance(job.ready_pct);
          end
        end
        RECEIVE: begin
          if (port.data_valid && port.data_ready) begin
            check_beat();
          end
          if (state == RECEIVE) begin
            port.data_ready <= chance(job.ready_pct);
          end
        end
        default: state = IDLE;
      endcase
    end
  end

endmodule
