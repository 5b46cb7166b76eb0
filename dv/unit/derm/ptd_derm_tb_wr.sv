// =============================================================================
// ptd_derm_tb_wr.sv : DMA write-client model with latency and faults
// =============================================================================

module ptd_derm_tb_wr
  import ptd_pkg::*;
  import ptd_derm_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ptd_dma_wr_if.dma port
);

  typedef enum {
    WR_IDLE,
    WR_DATA,
    WR_RESP
  } state_e;

  state_e state;
  longint unsigned address;
  int unsigned length;
  int unsigned written;
  int unsigned countdown;
  bit failing;
  logic [1:0] fail_resp;
  fault_t fault;

  always @(posedge clk) begin
    if (!rst_n) begin
      state           <= WR_IDLE;
      port.req_ready  <= 1'b0;
      port.data_ready <= 1'b0;
      port.rsp_valid  <= 1'b0;
      port.rsp_err    <= 1'b0;
      port.rsp_resp   <= RESP_OKAY;
    end else begin
      if (port.data_valid && port.data_ready && state != WR_DATA) begin
        fail("write data outside a transfer");
      end
      unique case (state)
        WR_IDLE: begin
          port.req_ready <= !stall() && !backpressure;
          if (port.req_valid && port.req_ready) begin
            address = longint'(port.req_addr);
            length  = int'(port.req_len);
            written = 0;
            failing = 1'b0;
            if (take_fault(write_faults, address, fault)) begin
              failing   = 1'b1;
              fail_resp = fault.resp;
            end
            if (write_count.exists(address)) begin
              write_count[address]++;
            end else begin
              write_count[address] = 1;
            end
            port.req_ready <= 1'b0;
            port.data_ready <= !stall() && !backpressure;
            state <= WR_DATA;
          end
        end
        WR_DATA: begin
          port.data_ready <= !stall() && !backpressure;
          if (port.data_valid && port.data_ready) begin
            int unsigned count;
            count = (length - written > BEAT_BYTES) ? BEAT_BYTES : length - written;
            for (int i = 0; i < int'(count); i++) begin
              mem_write(address + longint'(written) + longint'(i), port.data[8*i+:8]);
            end
            if (port.data_last != (written + count == length)) begin
              fail($sformatf(
                   "write last flag %0d at byte %0d of %0d", port.data_last, written, length));
            end
            written += count;
            if (written == length) begin
              port.data_ready <= 1'b0;
              countdown = latency();
              state <= WR_RESP;
            end
          end
        end
        default: begin
          if (port.rsp_valid && port.rsp_ready) begin
            port.rsp_valid <= 1'b0;
            state <= WR_IDLE;
          end else if (!port.rsp_valid) begin
            if (countdown == 0) begin
              port.rsp_valid <= 1'b1;
              port.rsp_err   <= failing;
              port.rsp_resp  <= failing ? fail_resp : RESP_OKAY;
            end else begin
              countdown--;
            end
          end
        end
      endcase
    end
  end

endmodule
