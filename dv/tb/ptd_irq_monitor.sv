// =============================================================================
// ptd_irq_monitor.sv : interrupt edge recorder and waits
// =============================================================================

module ptd_irq_monitor
  import ptd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic irq
);

  logic            level;
  int unsigned     rises;
  int unsigned     falls;
  longint unsigned last_rise;
  longint unsigned last_fall;
  longint unsigned high_cycles;

  // Level that the current hold check expects, or none
  bit              hold_active;
  logic            hold_level;
  string           hold_reason;

  initial begin
    level       = 1'b0;
    rises       = 0;
    falls       = 0;
    last_rise   = 0;
    last_fall   = 0;
    high_cycles = 0;
    hold_active = 1'b0;
    hold_level  = 1'b0;
    hold_reason = "";
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (irq !== 1'b0) fail("irq asserted while rst_n is low");
        level = 1'b0;
        continue;
      end
      if ($isunknown(irq)) fail("irq unknown");
      if (irq && !level) begin
        rises++;
        last_rise = cycle;
      end
      if (!irq && level) begin
        falls++;
        last_fall = cycle;
      end
      level = irq;
      if (irq) high_cycles++;
      if (hold_active && irq !== hold_level) begin
        fail($sformatf("irq went %0d: %s", irq, hold_reason));
      end
    end
  end

  // ===========================================================================
  // Waits
  // ===========================================================================
  task automatic wait_level(input logic value, input int unsigned timeout, input string what);
    for (int unsigned i = 0; i <= timeout; i++) begin
      if (irq === value && rst_n) return;
      @(posedge clk);
    end
    fail($sformatf("irq not %0d within %0d cycles: %s", value, timeout, what));
  endtask

  // Waits for the level and returns the cycles taken
  task automatic wait_level_count(input logic value, input int unsigned timeout,
                                  output int unsigned waited);
    waited = 0;
    while (waited <= timeout) begin
      @(posedge clk);
      if (irq === value) return;
      waited++;
    end
    waited = timeout + 1;
  endtask

  // Fails at once if irq leaves the level until release_hold is called
  function automatic void hold(input logic value, input string reason);
    if (irq !== value) fail($sformatf("irq is %0d at hold start: %s", irq, reason));
    hold_active = 1'b1;
    hold_level  = value;
    hold_reason = reason;
  endfunction

  function automatic void release_hold();
    hold_active = 1'b0;
  endfunction

  task automatic expect_steady(input logic value, input int unsigned cycles, input string reason);
    hold(value, reason);
    repeat (cycles) @(posedge clk);
    release_hold();
  endtask

endmodule
