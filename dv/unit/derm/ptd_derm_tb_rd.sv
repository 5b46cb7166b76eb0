// =============================================================================
// ptd_derm_tb_rd.sv : DMA read-client model with latency and faults
// =============================================================================

module ptd_derm_tb_rd
  import ptd_pkg::*;
  import ptd_derm_tb_pkg::*;
#(
    parameter int unsigned CLIENT = CLIENT_IN
) (
    input logic clk,
    input logic rst_n,
    ptd_dma_rd_if.dma port
);

  typedef enum {
    RD_IDLE,
    RD_WAIT,
    RD_DATA
  } state_e;

  state_e state;
  longint unsigned address;
  int unsigned length;
  int unsigned sent;
  int unsigned beats;
  int unsigned countdown;
  int fail_beat;
  logic [1:0] fail_resp;
  int unsigned current_bytes;
  fault_t fault;

  // Next beat: data, or the error beat that ends a failing transfer
  task automatic present();
    beat_t data;
    int unsigned count;
    if (fail_beat >= 0 && beats == int'(fail_beat)) begin
      port.data       <= '0;
      port.data_bytes <= '0;
      port.data_last  <= 1'b1;
      port.data_err   <= 1'b1;
      port.data_resp  <= fail_resp;
      current_bytes = 0;
    end else begin
      count = (length - sent > BEAT_BYTES) ? BEAT_BYTES : length - sent;
      for (int i = 0; i < int'(BEAT_BYTES); i++) begin
        data[8*i+:8] = (i < int'(count)) ? mem_read(address + longint'(sent) + longint'(i)) :
            8'($urandom);
      end
      port.data       <= data;
      port.data_bytes <= (BEAT_OFS_W + 1)'(count);
      port.data_last  <= (sent + count == length);
      port.data_err   <= 1'b0;
      port.data_resp  <= RESP_OKAY;
      current_bytes = count;
    end
    port.data_valid <= 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      state           <= RD_IDLE;
      port.req_ready  <= 1'b0;
      port.data_valid <= 1'b0;
      port.data_last  <= 1'b0;
      port.data_err   <= 1'b0;
    end else begin
      unique case (state)
        RD_IDLE: begin
          port.req_ready <= !stall() && !backpressure;
          if (port.req_valid && port.req_ready) begin
            address   = longint'(port.req_addr);
            length    = int'(port.req_len);
            sent      = 0;
            beats     = 0;
            fail_beat = -1;
            fail_resp = RESP_OKAY;
            if (take_fault(read_faults[CLIENT], address, fault)) begin
              fail_beat = int'(fault.beat);
              if (fail_beat > int'((length - 1) / BEAT_BYTES)) begin
                fail_beat = int'((length - 1) / BEAT_BYTES);
              end
              fail_resp = fault.resp;
            end
            if (length == 0) begin
              fail("zero-length read request");
            end
            port.req_ready <= 1'b0;
            countdown = latency();
            state <= RD_WAIT;
          end
        end
        RD_WAIT: begin
          if (countdown == 0) begin
            state <= RD_DATA;
            if (!stall()) begin
              present();
            end
          end else begin
            countdown--;
          end
        end
        default: begin
          if (port.data_valid && port.data_ready) begin
            sent += current_bytes;
            beats++;
            if (port.data_last) begin
              port.data_valid <= 1'b0;
              state <= RD_IDLE;
            end else if (stall()) begin
              port.data_valid <= 1'b0;
            end else begin
              present();
            end
          end else if (!port.data_valid && !stall()) begin
            present();
          end
        end
      endcase
    end
  end

endmodule
