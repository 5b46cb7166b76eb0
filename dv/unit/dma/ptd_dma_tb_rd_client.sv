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

  // Requests travel from the job queue to the request port, then wait in
  // accepted order for their data.
  xfer_t       request;
  bit          requesting;
  xfer_t       pending    [$];
  int unsigned got;
  bit          in_reset;

  task automatic present(input xfer_t queued);
    request    = queued;
    requesting = 1'b1;
    port.req_valid <= 1'b1;
    port.req_addr  <= addr_t'(queued.addr);
    port.req_len   <= dma_len_t'(queued.len);
  endtask

  function automatic bit may_present();
    return rd_jobs[CLIENT].size() != 0 && (max_inflight == 0 || pending.size() < max_inflight);
  endfunction

  function automatic void update_active();
    rd_active[CLIENT]   = requesting || pending.size() != 0;
    rd_inflight[CLIENT] = pending.size();
  endfunction

  task automatic finish();
    xfer_t job;
    job = pending.pop_front();
    got = 0;
    rd_done[CLIENT]++;
    if (job.expect_resp != RESP_OKAY) begin
      range_t range;
      range.addr = job.addr;
      range.len  = job.len;
      closed_reads[CLIENT].push_back(range);
      drop_windows(beat_floor(job.addr), beat_ceil(job.addr + u64'(job.len)));
    end
  endtask

  task automatic check_beat();
    xfer_t       job;
    int unsigned bytes;
    int unsigned expect_bytes;
    string       name;
    if (pending.size() == 0) begin
      fail($sformatf("read client %0d: data beat with no transfer accepted", CLIENT));
      return;
    end
    job  = pending[0];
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
      // Reset abandons every transfer in flight
      if (!in_reset) begin
        foreach (pending[i]) begin
          drop_windows(beat_floor(pending[i].addr), beat_ceil(pending[i].addr + u64'(pending[i].len)
                       ));
        end
        if (requesting) begin
          drop_windows(beat_floor(request.addr), beat_ceil(request.addr + u64'(request.len)));
        end
        pending.delete();
        requesting = 1'b0;
        got        = 0;
        in_reset   = 1'b1;
        port.req_valid  <= 1'b0;
        port.data_ready <= 1'b0;
      end
      if (hold_in_reset && !requesting && may_present()) begin
        present(rd_jobs[CLIENT].pop_front());
      end
      update_active();
    end else begin
      in_reset = 1'b0;

      // Request port
      if (requesting && port.req_valid && port.req_ready) begin
        rd_accept_cycle[CLIENT] = cycle;
        pending.push_back(request);
        if (pending.size() > rd_peak_inflight[CLIENT]) rd_peak_inflight[CLIENT] = pending.size();
        requesting = 1'b0;
        port.req_valid <= 1'b0;
      end
      if (!requesting && may_present() && chance(request_pct)) begin
        present(rd_jobs[CLIENT].pop_front());
      end

      // Data port
      if (port.data_valid && port.data_ready) begin
        check_beat();
      end
      port.data_ready <= (pending.size() != 0 || requesting) && chance(
          pending.size() != 0 ? pending[0].ready_pct : 100
      );
      update_active();
    end
  end

endmodule
