// =============================================================================
// ptd_enc_write.sv : output beat queue and encoder output writes
// =============================================================================

// Beats of later jobs wait in the beat queue while a write is filled. After
// its last beat a job moves to the completion queue, where it waits for its
// write response while the writes of later jobs go ahead.
module ptd_enc_write
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // beats from the rate matcher
    input  logic  push,
    input  beat_t push_data,
    input  logic  push_last,
    output logic  room,

    // job
    input  logic     start,
    input  enc_job_t job,
    output logic     idle,
    output logic     leave,

    // completed jobs in order
    output logic      complete,
    output enc_done_t complete_job,
    input  logic      complete_ready,

    // DMA write client
    output logic           req_valid,
    input  logic           req_ready,
    output addr_t          req_addr,
    output dma_len_t       req_len,
    output logic           data_valid,
    input  logic           data_ready,
    output beat_t          data,
    output logic           data_last,
    input  logic           wr_rsp_valid,
    output logic           wr_rsp_ready,
    input  logic           wr_rsp_err,
    input  logic     [1:0] wr_rsp_resp
);

  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OCC_W = PTR_W + 1;
  localparam int unsigned ROOM_MARGIN = 8;
  localparam int unsigned ENTRY_W = AXI_DATA_W + 1;

  localparam int unsigned DONE_W = $clog2(DONE_DEPTH);

  typedef enum logic [1:0] {
    W_IDLE,
    W_REQ,
    W_DATA
  } write_state_e;

  typedef struct packed {
    enc_done_t job;
    logic      writes;
  } done_entry_t;

  // ===========================================================================
  // Beat queue
  // ===========================================================================
  logic [  PTR_W-1:0]              wr_ptr;
  logic [  PTR_W-1:0]              rd_ptr;
  logic [  OCC_W-1:0]              stored;
  logic [  OCC_W-1:0]              held;
  logic                            ram_re;
  logic [ENTRY_W-1:0]              ram_rdata;
  logic                            in_flight;
  logic [        1:0][ENTRY_W-1:0] head;
  logic [        1:0]              head_count;
  logic                            pop;

  // Reads are issued only into free head slots, counting the one in flight
  assign ram_re = stored != '0 && ({1'b0, head_count} + 3'(in_flight) - 3'(pop)) < 3'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      stored     <= '0;
      held       <= '0;
      in_flight  <= 1'b0;
      head_count <= '0;
      room       <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (ram_re) rd_ptr <= rd_ptr + 1'b1;
      stored     <= stored + OCC_W'(push) - OCC_W'(ram_re);
      held       <= held + OCC_W'(push) - OCC_W'(pop);
      in_flight  <= ram_re;
      head_count <= head_count + 2'(in_flight) - 2'(pop);
      room       <= (held + OCC_W'(push) - OCC_W'(pop)) <= OCC_W'(OUT_DEPTH - ROOM_MARGIN);
    end
  end

  ptd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr),
      .wdata({push_last, push_data}),
      .re   (ram_re),
      .raddr(rd_ptr),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (pop) begin
      head[0] <= head[1];
    end
    if (in_flight) begin
      if (head_count == 2'd0 || (head_count == 2'd1 && pop)) begin
        head[0] <= ram_rdata;
      end else begin
        head[1] <= ram_rdata;
      end
    end
  end

  // ===========================================================================
  // Write sequence
  // ===========================================================================
  write_state_e state;

  done_entry_t  done_push_entry;
  logic         done_push;
  logic         done_room;

  assign idle = state == W_IDLE;
  assign req_valid = state == W_REQ;
  assign data_valid = state == W_DATA && head_count != '0;
  assign data = head[0][AXI_DATA_W-1:0];
  assign data_last = head[0][AXI_DATA_W];
  assign pop = data_valid && data_ready;

  // A failed job moves straight on and waits for no response
  assign done_push = (state == W_IDLE && start && job.status != ST_OK && done_room)
                  || (pop && data_last);
  assign leave = done_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
    end else begin
      unique case (state)
        W_IDLE: begin
          if (start && job.status == ST_OK && done_room) state <= W_REQ;
        end
        W_REQ:   if (req_ready) state <= W_DATA;
        W_DATA:  if (pop && data_last) state <= W_IDLE;
        default: state <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == W_IDLE && start) begin
      req_addr        <= job.out_addr;
      req_len         <= dma_len_t'(({1'b0, job.e} + (E_W + 1)'(7)) >> 3);
      done_push_entry <= '{job: done_of(job), writes: 1'b1};
    end
  end

  // ===========================================================================
  // Completion queue
  // ===========================================================================
  done_entry_t [DONE_DEPTH-1:0] done_queue;
  logic        [    DONE_W-1:0] done_wr;
  logic        [    DONE_W-1:0] done_rd;
  logic        [      DONE_W:0] done_count;
  logic                         done_pop;
  done_entry_t                  done_head;
  logic                         head_answered;
  logic                         head_failed;
  logic        [           1:0] head_resp;

  assign done_room    = done_count != (DONE_W + 1)'(DONE_DEPTH);
  assign done_head    = done_queue[done_rd];

  // Responses return in request order, so the oldest writing entry takes each
  assign wr_rsp_ready = done_count != '0 && done_head.writes && !head_answered;
  assign complete     = done_count != '0 && (!done_head.writes || head_answered);
  assign done_pop     = complete && complete_ready;

  always_comb begin
    complete_job = done_head.job;
    if (head_failed) begin
      complete_job.status    = ST_DMA_ERR;
      complete_job.err_field = dma_detail(XFER_ENC_OUT, head_resp);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_wr       <= '0;
      done_rd       <= '0;
      done_count    <= '0;
      head_answered <= 1'b0;
      head_failed   <= 1'b0;
      head_resp     <= RESP_OKAY;
    end else begin
      if (done_push) done_wr <= done_wr + 1'b1;
      if (done_pop) done_rd <= done_rd + 1'b1;
      done_count <= done_count + (DONE_W + 1)'(done_push) - (DONE_W + 1)'(done_pop);
      if (done_pop) begin
        head_answered <= 1'b0;
        head_failed   <= 1'b0;
      end else if (wr_rsp_valid && wr_rsp_ready) begin
        head_answered <= 1'b1;
        head_failed   <= wr_rsp_err;
        head_resp     <= wr_rsp_resp;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) begin
      done_queue[done_wr] <= (state == W_IDLE) ?
      '{job: done_of(job), writes: 1'b0}
      : done_push_entry;
    end
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (OUT_DEPTH < 2 || !is_pow2(OUT_DEPTH)) begin : g_out_check
    $error("OUT_DEPTH must be a power of two, at least 2");
  end
  if (DONE_DEPTH < 2 || !is_pow2(DONE_DEPTH)) begin : g_done_check
    $error("DONE_DEPTH must be a power of two, at least 2");
  end

endmodule
