// =============================================================================
// ptd_csr_if.sv : register file to job queue connection
// =============================================================================

// Strobes (ring_reset, cpl_reset, cpl_cons_write, irq_clear, cpl_err_clear)
// are high for the one cycle in which the register write commits. The new
// register value is visible from the next cycle. irq_clear covers the W1C
// causes only, since CPL_WRITE is a copy of CPL_ERR.VALID.
interface ptd_csr_if;
  import ptd_pkg::*;

  localparam int unsigned RINGS = 2;

  // descriptor rings, indexed by ring_e
  addr_t     [         RINGS-1:0]                  ring_base;
  logic      [         RINGS-1:0][RING_LOG2_W-1:0] ring_size;
  logic      [         RINGS-1:0]                  ring_enable;
  ring_idx_t [         RINGS-1:0]                  ring_prod;
  ring_idx_t [         RINGS-1:0]                  ring_cons;
  logic      [         RINGS-1:0]                  ring_reset;
  logic      [         RINGS-1:0]                  ring_active;

  // completion ring
  addr_t                                           cpl_base;
  logic      [   RING_LOG2_W-1:0]                  cpl_size;
  ring_idx_t                                       cpl_prod;
  ring_idx_t                                       cpl_cons;
  logic                                            cpl_cons_write;
  logic                                            cpl_reset;

  // interrupts
  logic      [    IRQ_CAUSES-1:0]                  irq_status;
  logic      [    IRQ_CAUSES-1:0]                  irq_mask;
  logic      [    IRQ_CAUSES-2:0]                  irq_clear;
  logic      [  COAL_COUNT_W-1:0]                  coal_count;
  logic      [COAL_TIMEOUT_W-1:0]                  coal_timeout;

  // completion-record write error
  logic                                            cpl_err_valid;
  logic      [               1:0]                  cpl_err_resp;
  ring_idx_t                                       cpl_err_index;
  logic                                            cpl_err_clear;

  logic                                            busy;

  modport csr(
      output ring_base,
      output ring_size,
      output ring_enable,
      output ring_prod,
      output ring_reset,
      output cpl_base,
      output cpl_size,
      output cpl_cons,
      output cpl_cons_write,
      output cpl_reset,
      output irq_mask,
      output irq_clear,
      output coal_count,
      output coal_timeout,
      output cpl_err_clear,
      input ring_cons,
      input ring_active,
      input cpl_prod,
      input irq_status,
      input cpl_err_valid,
      input cpl_err_resp,
      input cpl_err_index,
      input busy
  );

  modport jq(
      input ring_base,
      input ring_size,
      input ring_enable,
      input ring_prod,
      input ring_reset,
      input cpl_base,
      input cpl_size,
      input cpl_cons,
      input cpl_cons_write,
      input cpl_reset,
      input irq_mask,
      input irq_clear,
      input coal_count,
      input coal_timeout,
      input cpl_err_clear,
      output ring_cons,
      output ring_active,
      output cpl_prod,
      output irq_status,
      output cpl_err_valid,
      output cpl_err_resp,
      output cpl_err_index,
      output busy
  );
endinterface
