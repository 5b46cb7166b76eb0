// =============================================================================
// ptd_enc_load.sv : encoder input and table reads, several in flight
// =============================================================================

module ptd_enc_load
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job at the issue pointer
    input  logic     issue_valid,
    // Only the address, size and table fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t issue_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     issue_take,
    output logic     issue_alloc,
    output in_addr_t issue_base,
    output in_rows_t issue_rows,

    // jobs leave in issue order once their input has arrived
    output logic       loaded,
    output logic       loaded_failed,
    output logic [1:0] loaded_resp,

    // rows given back in job order by the encode stage
    input logic     release_valid,
    input in_rows_t release_rows,

    // DMA read client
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

    // input ring writes
    output logic     buf_we,
    output in_addr_t buf_waddr,
    output beat_t    buf_wdata,

    // table beats of the job being encoded
    output logic        tbl_valid,
    input  logic        tbl_ready,
    output beat_t       tbl_data,
    output logic        tbl_last,
    output logic        tbl_err,
    output logic  [1:0] tbl_resp
);

  localparam int unsigned QUEUE_W = $clog2(LOADS_MAX);
  localparam int unsigned FREE_W = IN_ADDR_W + 1;
  localparam int unsigned RING_ROWS = 1 << IN_ADDR_W;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_INPUT,
    KIND_TABLE
  } kind_e;

  typedef struct packed {
    kind_e    kind;
    in_addr_t base;
  } entry_t;

  // ===========================================================================
  // Request issue
  // ===========================================================================
  entry_t   [LOADS_MAX-1:0] queue;
  logic     [  QUEUE_W-1:0] queue_wr;
  logic     [  QUEUE_W-1:0] queue_rd;
  logic     [    QUEUE_W:0] queue_count;
  logic                     queue_push;
  logic                     queue_pop;
  entry_t                   push_entry;
  entry_t                   head;

  in_addr_t                 alloc_row;
  logic     [   FREE_W-1:0] free_rows;
  in_rows_t                 job_rows;
  logic                     rows_fit;
  logic                     table_next;
  logic                     is_table;
  logic                     job_ok;
  logic                     queue_room;

  assign job_ok     = issue_job.status == ST_OK;
  assign is_table   = issue_job.ilv_mode == ILV_TABLE;
  assign job_rows   = in_rows_of(issue_job.k);
  assign rows_fit   = free_rows >= FREE_W'(job_rows);
  assign queue_room = queue_count != (QUEUE_W + 1)'(LOADS_MAX);

  // A failed job takes a queue entry of its own so that it leaves in order
  always_comb begin
    req_valid  = 1'b0;
    req_addr   = issue_job.in_addr;
    req_len    = dma_len_t'(issue_job.k[K_W-1:3]);
    queue_push = 1'b0;
    issue_take = 1'b0;
    push_entry = '{kind: KIND_NONE, base: alloc_row};
    if (issue_valid && queue_room) begin
      if (table_next) begin
        req_valid  = 1'b1;
        req_addr   = issue_job.table_addr;
        req_len    = dma_len_t'({issue_job.k, 1'b0});
        push_entry = '{kind: KIND_TABLE, base: alloc_row};
        queue_push = req_ready;
        issue_take = req_ready;
      end else if (!job_ok) begin
        queue_push = 1'b1;
        issue_take = 1'b1;
      end else if (rows_fit) begin
        req_valid  = 1'b1;
        push_entry = '{kind: KIND_INPUT, base: alloc_row};
        queue_push = req_ready;
        issue_take = req_ready && !is_table;
      end
    end
  end

  // Rows are taken with the input request, a table job's table read follows it
  assign issue_alloc = queue_push && push_entry.kind == KIND_INPUT;
  assign issue_base  = alloc_row;
  assign issue_rows  = job_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_next <= 1'b0;
      alloc_row  <= '0;
      free_rows  <= FREE_W'(RING_ROWS);
    end else begin
      if (issue_alloc) begin
        alloc_row  <= alloc_row + in_addr_t'(job_rows);
        table_next <= is_table;
      end else if (queue_push) begin
        table_next <= 1'b0;
      end
      free_rows <= free_rows
                 - (issue_alloc ? FREE_W'(job_rows) : '0)
                 + (release_valid ? FREE_W'(release_rows) : '0);
    end
  end

  // ===========================================================================
  // Request queue
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) queue_wr <= queue_wr + 1'b1;
      if (queue_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue[queue_wr] <= push_entry;
  end

  assign head = queue[queue_rd];

  // ===========================================================================
  // Data
  // ===========================================================================
  logic     queued;
  logic     beat_take;
  logic     drop_table;
  in_addr_t row;

  assign queued = queue_count != '0;

  // Table beats of a job whose input failed are read and dropped
  always_comb begin
    data_ready = 1'b0;
    if (queued) begin
      unique case (head.kind)
        KIND_INPUT: data_ready = 1'b1;
        KIND_TABLE: data_ready = drop_table || tbl_ready;
        default:    data_ready = 1'b0;
      endcase
    end
  end

  assign beat_take = data_valid && data_ready;
  assign queue_pop = queued && (head.kind == KIND_NONE || (beat_take && data_last));

  assign buf_we    = beat_take && head.kind == KIND_INPUT && !data_err;
  assign buf_waddr = head.base + row;
  assign buf_wdata = data;

  assign tbl_valid = queued && head.kind == KIND_TABLE && !drop_table && data_valid;
  assign tbl_data  = data;
  assign tbl_last  = data_last;
  assign tbl_err   = data_err;
  assign tbl_resp  = data_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row        <= '0;
      drop_table <= 1'b0;
    end else begin
      if (queue_pop) row <= '0;
      else if (beat_take) row <= row + 1'b1;
      if (beat_take && data_last && head.kind == KIND_INPUT) drop_table <= data_err;
    end
  end

  // ===========================================================================
  // Completion in order
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded        <= 1'b0;
      loaded_failed <= 1'b0;
      loaded_resp   <= RESP_OKAY;
    end else begin
      loaded        <= queue_pop && head.kind != KIND_TABLE;
      loaded_failed <= head.kind == KIND_INPUT && data_err;
      loaded_resp   <= data_resp;
    end
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (LOADS_MAX < 2 || !is_pow2(LOADS_MAX)) begin : g_loads_check
    $error("LOADS_MAX must be a power of two, at least 2");
  end

endmodule
