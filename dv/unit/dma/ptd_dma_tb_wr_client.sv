// =============================================================================
// ptd_dma_tb_wr_client.sv : DMA write client model and memory checker
// =============================================================================

module ptd_dma_tb_wr_client
  import ptd_pkg::*;
  import ptd_dma_tb_pkg::*;
#(
    parameter int unsigned CLIENT = 0,
    parameter bit          STOP   = 1'b0
) (
    input logic clk,
    input logic rst_n,
    ptd_dma_wr_if.client port
);

  localparam int unsigned GUARD = 2 * BEAT_BYTES;

  typedef struct {
    xfer_t        job;
    byte unsigned payload[];
    byte unsigned original[];
    int unsigned  beats;
  } write_t;

  // A request is presented, then sends its data, then waits for its
  // response. Data of the next request may start before the one ahead of
  // it has its response.
  write_t      request;
  bit          requesting;
  write_t      sending    [$];
  write_t      answering  [$];
  int unsigned sent;
  bit          in_reset;

  // Payload bytes always differ from what memory holds, so a lost write shows
  function automatic write_t prepare(input xfer_t queued);
    write_t write;
    write.job      = queued;
    write.beats    = (queued.len + BEAT_BYTES - 1) / BEAT_BYTES;
    write.payload  = new[queued.len];
    write.original = new[queued.len + 2 * GUARD];
    foreach (write.original[i]) begin
      write.original[i] = peek(queued.addr - u64'(GUARD) + u64'(i));
    end
    foreach (write.payload[i]) begin
      write.payload[i] = byte'($urandom());
      if (write.payload[i] == write.original[GUARD+i]) begin
        write.payload[i] = ~write.payload[i];
      end
    end
    return write;
  endfunction

  task automatic present(input xfer_t queued);
    range_t range;
    request    = prepare(queued);
    requesting = 1'b1;
    range.addr = queued.addr;
    range.len  = queued.len;
    open_writes[CLIENT].push_back(range);
    port.req_valid <= 1'b1;
    port.req_addr  <= addr_t'(queued.addr);
    port.req_len   <= dma_len_t'(queued.len);
  endtask

  // A job with a gap waits that many cycles after the previous accept
  function automatic bit may_present();
    return wr_jobs[CLIENT].size() != 0
        && (max_inflight == 0 || sending.size() + answering.size() < max_inflight)
        && cycle >= wr_accept_cycle[CLIENT] + u64'(wr_jobs[CLIENT][0].gap);
  endfunction

  function automatic void update_active();
    wr_active[CLIENT]   = requesting || sending.size() != 0 || answering.size() != 0;
    wr_inflight[CLIENT] = sending.size() + answering.size();
  endfunction

  // Lanes past the end carry junk that must never reach memory
  function automatic beat_t beat_data(bit from_request, int unsigned index);
    beat_t beat;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      int unsigned offset;
      offset = index * BEAT_BYTES + lane;
      if (from_request) begin
        beat[lane*8+:8] = (offset < request.job.len) ? request.payload[offset] : byte'($urandom());
      end else begin
        beat[lane*8+:8] = (offset < sending[0].job.len) ? sending[0].payload[offset]
                                                        : byte'($urandom());
      end
    end
    return beat;
  endfunction

  // The data port offers the oldest write still sending, or the one being
  // requested, which the DMA must not take before accepting it.
  task automatic offer_beat();
    if (sending.size() != 0) begin
      port.data_valid <= chance(sending[0].job.ready_pct);
      port.data       <= beat_data(1'b0, sent);
      port.data_last  <= (sent + 1 == sending[0].beats);
    end else if (requesting && sent == 0 && chance(30)) begin
      port.data_valid <= 1'b1;
      port.data       <= beat_data(1'b1, 0);
      port.data_last  <= (request.beats == 1);
    end else begin
      port.data_valid <= 1'b0;
    end
  endtask

  // Checks the oldest write against its response and memory
  task automatic check_memory();
    string name;
    bit    failed;
    name = $sformatf("write client %0d job %h+%0d", CLIENT, answering[0].job.addr,
                     answering[0].job.len);
    failed = 1'b0;

    // A stopping client gets err with OKAY for a transfer that was never
    // issued, and memory must be untouched
    if (STOP && port.rsp_err && port.rsp_resp == RESP_OKAY) begin
      range_t range;
      for (int i = 0; i < answering[0].job.len + 2 * GUARD && !failed; i++) begin
        if (peek(answering[0].job.addr - u64'(GUARD) + u64'(i)) != answering[0].original[i]) begin
          fail($sformatf("%s: returned unwritten, but byte %0d changed", name, int'(i) - int'(GUARD)
               ));
          failed = 1'b1;
        end
      end
      range.addr = answering[0].job.addr;
      range.len  = answering[0].job.len;
      unwritten.push_back(range);
      closed_writes[CLIENT].push_back(range);
      return;
    end

    // Response
    if (port.rsp_err != (answering[0].job.expect_resp != RESP_OKAY)) begin
      fail($sformatf(
           "%s: err=%0d, expected code %0d", name, port.rsp_err, answering[0].job.expect_resp));
    end else if (port.rsp_err && port.rsp_resp != answering[0].job.expect_resp) begin
      fail($sformatf(
           "%s: error code %0d, expected %0d", name, port.rsp_resp, answering[0].job.expect_resp));
    end

    // Bytes inside the transfer. A failed one has written the bytes of its
    // bursts taken with OKAY and no others.
    for (int i = 0; i < answering[0].job.len && !failed; i++) begin
      u64           addr;
      byte unsigned now;
      bit           taken;
      string        place;
      addr  = answering[0].job.addr + u64'(i);
      now   = peek(addr);
      taken = in_ranges(issued_ok[CLIENT], addr);
      if ((port.rsp_err && !taken) ? (now != answering[0].original[GUARD+i])
                                   : (now != answering[0].payload[i])) begin
        if (taken) place = "in a burst taken with OKAY";
        else place = "in no burst taken with OKAY";
        fail($sformatf(
             "%s: byte %0d is %h, wrote %h, was %h, %s",
             name,
             i,
             now,
             answering[0].payload[i],
             answering[0].original[GUARD+i],
             place
             ));
        failed = 1'b1;
      end
    end

    // Guard bytes on both sides
    for (int i = 0; i < GUARD && !failed; i++) begin
      if (peek(
              answering[0].job.addr - u64'(GUARD) + u64'(i)
          ) != answering[0].original[i] || peek(
              answering[0].job.addr + u64'(answering[0].job.len) + u64'(i)
          ) != answering[0].original[GUARD+answering[0].job.len+i]) begin
        fail($sformatf("%s: guard byte %0d changed", name, i));
        failed = 1'b1;
      end
    end

    if (port.rsp_err) begin
      range_t range;
      range.addr = answering[0].job.addr;
      range.len  = answering[0].job.len;
      closed_writes[CLIENT].push_back(range);
      wr_failed++;
    end else begin
      range_t range;
      range.addr = answering[0].job.addr;
      range.len  = answering[0].job.len;
      written.push_back(range);
      wr_bytes += answering[0].job.len;
    end
  endtask

  task automatic finish();
    write_t write;
    u64     low;
    u64     high;
    write = answering.pop_front();
    wr_done[CLIENT]++;
    low  = beat_floor(write.job.addr);
    high = beat_ceil(write.job.addr + u64'(write.job.len));
    drop_range(open_writes[CLIENT], write.job.addr);
    drop_overlaps(issued_ok[CLIENT], low, high);
    if (write.job.expect_resp != RESP_OKAY) drop_windows(low, high);
  endtask

  task automatic abandon(u64 addr, int unsigned len);
    drop_range(open_writes[CLIENT], addr);
    drop_overlaps(issued_ok[CLIENT], beat_floor(addr), beat_ceil(addr + u64'(len)));
    drop_windows(beat_floor(addr), beat_ceil(addr + u64'(len)));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // Reset abandons every transfer in flight
      if (!in_reset) begin
        foreach (sending[i]) abandon(sending[i].job.addr, sending[i].job.len);
        foreach (answering[i]) abandon(answering[i].job.addr, answering[i].job.len);
        if (requesting) abandon(request.job.addr, request.job.len);
        sending.delete();
        answering.delete();
        requesting = 1'b0;
        sent       = 0;
        in_reset   = 1'b1;
        port.req_valid  <= 1'b0;
        port.data_valid <= 1'b0;
        port.rsp_ready  <= 1'b0;
      end
      if (hold_in_reset && !requesting && may_present()) begin
        present(wr_jobs[CLIENT].pop_front());
      end
      update_active();
    end else begin
      in_reset = 1'b0;

      // Request port
      if (requesting && port.req_valid && port.req_ready) begin
        wr_accept_cycle[CLIENT] = cycle;
        sending.push_back(request);
        if (sending.size() + answering.size() > wr_peak_inflight[CLIENT]) begin
          wr_peak_inflight[CLIENT] = sending.size() + answering.size();
        end
        requesting = 1'b0;
        port.req_valid <= 1'b0;
      end
      if (!requesting && may_present() && chance(request_pct)) begin
        present(wr_jobs[CLIENT].pop_front());
      end

      // Data port
      if (port.data_valid && port.data_ready) begin
        if (wr_beats[CLIENT] == 0) wr_first_cycle[CLIENT] = cycle;
        wr_last_cycle[CLIENT] = cycle;
        wr_beats[CLIENT]++;
        sent++;
        if (sent == sending[0].beats) begin
          answering.push_back(sending.pop_front());
          sent = 0;
        end
        offer_beat();
      end else if (!port.data_valid) begin
        offer_beat();
      end

      // Response port
      if (port.rsp_valid && port.rsp_ready) begin
        if (answering.size() == 0) begin
          fail($sformatf("write client %0d: response with no transfer sent", CLIENT));
        end else begin
          check_memory();
          finish();
        end
      end
      port.rsp_ready <= chance(answering.size() != 0 ? answering[0].job.ready_pct : 100);
      update_active();
    end
  end

endmodule
