// =============================================================================
// ptd_jq_irq.sv : interrupt coalescing over pending completions
// =============================================================================

module ptd_jq_irq
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completion ring
    input logic      [RING_LOG2_W-1:0] cpl_size,
    input ring_idx_t                   cpl_prod,
    input ring_idx_t                   cpl_cons,
    input logic                        cpl_cons_write,
    input logic                        cpl_reset,
    input logic                        cpl_err_valid,

    // records reaching memory
    input logic      record_done,
    input logic      record_error,
    input ring_idx_t record_index,

    // registers
    input  logic [  COAL_COUNT_W-1:0] coal_count,
    input  logic [COAL_TIMEOUT_W-1:0] coal_timeout,
    input  logic [    IRQ_CAUSES-1:0] irq_mask,
    input  logic [    IRQ_CAUSES-2:0] irq_clear,
    output logic [    IRQ_CAUSES-1:0] irq_status,

    output logic irq
);

  // ===========================================================================
  // Pending records and age
  // ===========================================================================
  ring_idx_t                      size_mask;
  ring_idx_t                      pending;
  logic      [COAL_TIMEOUT_W-1:0] age;

  assign size_mask = ~(RING_IDX_W'('1) << cpl_size);
  assign pending   = (cpl_prod - cpl_cons) & size_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (cpl_cons_write || cpl_reset || pending == '0) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  // ===========================================================================
  // Newest error record
  // ===========================================================================
  // Any pending error implies the newest error record is pending, so one
  // index is enough. A later record in the same slot means it was consumed.
  logic      error_seen;
  ring_idx_t error_index;
  ring_idx_t error_distance;

  always_ff @(posedge clk) begin
    if (!rst_n || cpl_reset) begin
      error_seen <= 1'b0;
    end else if (record_done) begin
      if (record_error) begin
        error_seen <= 1'b1;
      end else if (record_index == error_index) begin
        error_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_done && record_error) error_index <= record_index;
  end

  assign error_distance = (cpl_prod - error_index) & size_mask;

  // ===========================================================================
  // Causes
  // ===========================================================================
  logic [IRQ_CAUSES-2:0] holds;
  logic [IRQ_CAUSES-2:0] latched;
  logic                  irq_reg;

  always_comb begin
    holds            = '0;
    holds[IRQ_COUNT] = coal_count != '0 && pending >= coal_count;
    holds[IRQ_TIMER] = coal_timeout != '0 && pending != '0 && age >= coal_timeout;
    holds[IRQ_ERROR] = error_seen && error_distance != '0 && error_distance <= pending;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latched <= '0;
      irq_reg <= 1'b0;
    end else begin
      latched <= holds | (latched & ~irq_clear);
      irq_reg <= |(irq_status & irq_mask);
    end
  end

  // CPL_WRITE is the top cause and mirrors CPL_ERR.VALID
  assign irq_status = {cpl_err_valid, latched};
  assign irq        = rst_n && irq_reg;

endmodule
