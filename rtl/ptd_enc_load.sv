// =============================================================================
// ptd_enc_load.sv : encoder input read and lane set-up
// =============================================================================

module ptd_enc_load
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic           start,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t       job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           buffer,
    output logic           done,
    output logic           failed,
    output logic     [1:0] fail_resp,

    // DMA read client, while the load stage owns it
    output logic           req_valid,
    input  logic           req_ready,
    output addr_t          req_addr,
    output dma_len_t       req_len,
    input  logic           data_valid,
    output logic           data_ready,
    input  beat_t          data,
    input  logic           data_last,
    input  logic           data_err,
    input  logic     [1:0] data_resp,

    // input buffer writes
    output logic     buf_we,
    output in_addr_t buf_waddr,
    output beat_t    buf_wdata,

    // lane start values of the last loaded job
    output k_t [ENC_LANES-1:0] pi_start,
    output k_t [ENC_LANES-1:0] step_start,
    output k_t                 step_delta
);

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_REQ,
    LOAD_DATA,
    LOAD_WAIT
  } load_state_e;

  load_state_e                state;
  logic                       prep_done;
  logic                       prep_pending;
  logic        [IN_ROW_W-1:0] row;
  logic                       job_buffer;
  logic                       beat_take;

  // ===========================================================================
  // Read sequence
  // ===========================================================================
  assign req_valid  = state == LOAD_REQ;
  assign data_ready = state == LOAD_DATA;
  assign beat_take  = data_valid && data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= LOAD_IDLE;
      prep_pending <= 1'b0;
      done         <= 1'b0;
      failed       <= 1'b0;
      fail_resp    <= RESP_OKAY;
    end else begin
      done <= 1'b0;
      if (prep_done) prep_pending <= 1'b0;
      unique case (state)
        LOAD_IDLE: begin
          if (start) begin
            state        <= LOAD_REQ;
            prep_pending <= 1'b1;
            failed       <= 1'b0;
            fail_resp    <= RESP_OKAY;
          end
        end
        LOAD_REQ: begin
          if (req_ready) state <= LOAD_DATA;
        end
        LOAD_DATA: begin
          if (beat_take && data_err) begin
            failed    <= 1'b1;
            fail_resp <= data_resp;
          end
          if (beat_take && data_last) state <= LOAD_WAIT;
        end
        LOAD_WAIT: begin
          if (!prep_pending) begin
            state <= LOAD_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == LOAD_IDLE && start) begin
      req_addr   <= job.in_addr;
      req_len    <= dma_len_t'(job.k[K_W-1:3]);
      job_buffer <= buffer;
      row        <= '0;
    end else if (beat_take) begin
      row <= row + 1'b1;
    end
  end

  // ===========================================================================
  // Buffer writes
  // ===========================================================================
  assign buf_we    = beat_take && !data_err;
  assign buf_waddr = {job_buffer, row};
  assign buf_wdata = data;

  // ===========================================================================
  // Lane set-up
  // ===========================================================================
  ptd_enc_prep u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (state == LOAD_IDLE && start),
      .k         (job.k),
      .f1        (job.f1),
      .f2        (job.f2),
      .done      (prep_done),
      .pi_start  (pi_start),
      .step_start(step_start),
      .step_delta(step_delta)
  );

endmodule
