// =============================================================================
// ptd_derm_tb_pkg.sv : memory model and error injection of the derm testbench
// =============================================================================

package ptd_derm_tb_pkg;
  import ptd_pkg::*;

  // ===========================================================================
  // Byte memory
  // ===========================================================================
  logic [7:0] mem[longint unsigned];

  // Bytes never written read back as a fixed pattern of their address
  function automatic logic [7:0] mem_read(input longint unsigned address);
    if (mem.exists(address)) begin
      return mem[address];
    end
    return 8'(address * 37 + 11);
  endfunction

  function automatic void mem_write(input longint unsigned address, input logic [7:0] value);
    mem[address] = value;
  endfunction

  // ===========================================================================
  // Bus timing, set from plusargs
  // ===========================================================================
  int unsigned stall_percent = 0;
  int unsigned latency_min = 20;
  int unsigned latency_max = 20;

  function automatic int unsigned latency();
    return latency_min + ($urandom % (latency_max - latency_min + 1));
  endfunction

  function automatic bit stall();
    return ($urandom % 100) < stall_percent;
  endfunction

  // Holds every request and write-data ready low while read data still flows
  bit backpressure = 1'b0;

  // ===========================================================================
  // Error injection: the next transfer starting inside [low, high) fails
  // ===========================================================================
  // Faults are queued because the next job is armed while the last one runs
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int unsigned     beat;
    logic [1:0]      resp;
  } fault_t;

  localparam int unsigned CLIENT_IN = 0;
  localparam int unsigned CLIENT_HARQ = 1;
  localparam int unsigned CLIENTS = 2;

  fault_t read_faults[CLIENTS][$];
  fault_t write_faults[$];

  // Takes the first queued fault that covers the address
  function automatic bit take_fault(inout fault_t faults[$], input longint unsigned address,
                                    output fault_t found);
    for (int i = 0; i < faults.size(); i++) begin
      if (address >= faults[i].low && address < faults[i].high) begin
        found = faults[i];
        faults.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // write requests seen per start address
  int unsigned write_count[longint unsigned];

  // ===========================================================================
  // Failures
  // ===========================================================================
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %s", message);
    end
  endfunction

endpackage
