// =============================================================================
// ptd_jq_ring.sv : prefetch queue and checkers of one ring
// =============================================================================

module ptd_jq_ring
  import ptd_pkg::*;
#(
    parameter ring_e       RING        = RING_DEC,
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned CHECKERS    = 2,
    parameter bit          ENCODER_EN  = 1'b1,
    parameter bit          HARQ_EN     = 1'b1,
    parameter bit          TABLE_EN    = 1'b1,
    parameter bit          SOFT_OUT_EN = 1'b1,
    parameter int unsigned HELD_W      = $clog2(QUEUE_DEPTH + CHECKERS + 2)
) (
    input logic clk,
    input logic rst_n,

    // from the fetch unit
    input  logic            beat_valid,
    input  logic      [1:0] beat_number,
    input  beat_t           beat_data,
    input  logic            push_valid,
    input  ring_idx_t       push_index,
    input  logic            push_err,
    input  logic      [1:0] push_resp,
    output logic            queue_pop,

    // checked jobs in descriptor order
    output logic job_valid,
    input  logic job_ready,
    output job_t job,

    // jobs held between queue and hand-over
    output logic [HELD_W-1:0] held
);

  localparam int unsigned ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned ROWS = QUEUE_DEPTH * DESC_BEATS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned PICK_W = (CHECKERS > 1) ? $clog2(CHECKERS) : 1;

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================
  ring_idx_t [QUEUE_DEPTH-1:0]      entry_index;
  logic      [QUEUE_DEPTH-1:0]      entry_err;
  logic      [QUEUE_DEPTH-1:0][1:0] entry_resp;
  logic      [    ENTRY_W-1:0]      entry_head;
  logic      [    ENTRY_W-1:0]      entry_tail;
  logic      [     FILL_W-1:0]      entry_fill;

  logic                             row_read;
  logic      [      ROW_W-1:0]      row_addr;
  beat_t                            row_data;

  ptd_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(ROWS)
  ) u_queue_ram (
      .clk  (clk),
      .we   (beat_valid),
      .waddr({entry_tail, beat_number}),
      .wdata(beat_data),
      .re   (row_read),
      .raddr(row_addr),
      .rdata(row_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_tail <= '0;
    end else if (push_valid) begin
      entry_tail <= entry_tail + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_index[entry_tail] <= push_index;
      entry_err[entry_tail]   <= push_err;
      entry_resp[entry_tail]  <= push_resp;
    end
  end

  // ===========================================================================
  // Descriptor reader
  // ===========================================================================
  // Four row reads fill the assembly register a cycle behind. The entry is
  // released with its last read, when no later write can reach its rows.
  logic                                       reading;
  logic      [    BEAT_W-1:0]                 read_beat;
  logic                                       capture;
  logic      [    BEAT_W-1:0]                 capture_beat;
  logic                                       capture_last;
  logic      [DESC_BEATS-1:0][AXI_DATA_W-1:0] assembly;
  logic                                       assembly_valid;
  ring_idx_t                                  assembly_index;
  logic                                       assembly_err;
  logic      [           1:0]                 assembly_resp;
  logic                                       assembly_take;
  logic                                       start;

  assign start     = !reading && !capture && entry_fill != '0 && (!assembly_valid || assembly_take);
  assign row_read  = reading && !entry_err[entry_head];
  assign row_addr  = {entry_head, read_beat};
  assign queue_pop = reading && (read_beat == '1 || entry_err[entry_head]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading        <= 1'b0;
      read_beat      <= '0;
      capture        <= 1'b0;
      capture_beat   <= '0;
      capture_last   <= 1'b0;
      assembly_valid <= 1'b0;
      entry_head     <= '0;
      entry_fill     <= '0;
    end else begin
      if (start) begin
        reading   <= 1'b1;
        read_beat <= '0;
      end else if (queue_pop) begin
        reading <= 1'b0;
      end else if (reading) begin
        read_beat <= read_beat + 1'b1;
      end

      capture      <= reading;
      capture_beat <= read_beat;
      capture_last <= queue_pop;

      if (queue_pop) entry_head <= entry_head + 1'b1;
      entry_fill <= entry_fill + FILL_W'(push_valid) - FILL_W'(queue_pop);

      if (capture && capture_last) begin
        assembly_valid <= 1'b1;
      end else if (assembly_take) begin
        assembly_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reading && read_beat == '0) begin
      assembly_index <= entry_index[entry_head];
      assembly_err   <= entry_err[entry_head];
      assembly_resp  <= entry_resp[entry_head];
    end
    if (capture && !assembly_err) assembly[capture_beat] <= row_data;
  end

  // ===========================================================================
  // Checkers in rotation
  // ===========================================================================
  logic [CHECKERS-1:0] check_in_valid;
  logic [CHECKERS-1:0] check_in_ready;
  logic [CHECKERS-1:0] check_out_valid;
  logic [CHECKERS-1:0] check_out_ready;
  job_t [CHECKERS-1:0] check_out_job;
  logic [  PICK_W-1:0] issue_pick;
  logic [  PICK_W-1:0] retire_pick;
  logic                retire;

  for (genvar unit = 0; unit < CHECKERS; unit++) begin : g_check
    assign check_in_valid[unit]  = assembly_valid && issue_pick == PICK_W'(unit);
    assign check_out_ready[unit] = job_ready && retire_pick == PICK_W'(unit);

    ptd_jq_check #(
        .ENCODER_EN (ENCODER_EN),
        .HARQ_EN    (HARQ_EN),
        .TABLE_EN   (TABLE_EN),
        .SOFT_OUT_EN(SOFT_OUT_EN)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (check_in_valid[unit]),
        .in_ready (check_in_ready[unit]),
        .in_desc  (assembly),
        .in_ring  (RING),
        .in_index (assembly_index),
        .in_err   (assembly_err),
        .in_resp  (assembly_resp),
        .out_valid(check_out_valid[unit]),
        .out_ready(check_out_ready[unit]),
        .out_job  (check_out_job[unit])
    );
  end

  assign assembly_take = assembly_valid && check_in_ready[issue_pick];
  assign job_valid     = check_out_valid[retire_pick];
  assign job           = check_out_job[retire_pick];
  assign retire        = job_valid && job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pick  <= '0;
      retire_pick <= '0;
    end else begin
      if (assembly_take) begin
        issue_pick <= (issue_pick == PICK_W'(CHECKERS - 1)) ? '0 : issue_pick + 1'b1;
      end
      if (retire) begin
        retire_pick <= (retire_pick == PICK_W'(CHECKERS - 1)) ? '0 : retire_pick + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic [HELD_W-1:0] checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= '0;
    end else begin
      checking <= checking + HELD_W'(assembly_take) - HELD_W'(retire);
    end
  end

  // an entry leaves the count with its last read and returns as the capture
  assign held = HELD_W'(entry_fill) + HELD_W'((capture && capture_last) || assembly_valid) +
      checking;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (QUEUE_DEPTH < 2 || !is_pow2(QUEUE_DEPTH)) begin : g_depth_check
    $error("QUEUE_DEPTH must be a power of two, at least 2");
  end

endmodule
