// =============================================================================
// ptd_enc_tb_pkg.sv : encoder testbench memory, jobs and vector reader
// =============================================================================

package ptd_enc_tb_pkg;
  import ptd_pkg::*;

  typedef longint unsigned u64;
  typedef byte unsigned bytes_t[];

  // ===========================================================================
  // Run settings
  // ===========================================================================
  int unsigned latency_min = 1;
  int unsigned latency_max = 40;
  int unsigned ready_pct = 70;
  int unsigned gap_pct = 30;

  // Write port, the same as the read port unless the vectors set it apart
  int unsigned wr_latency_min = 1;
  int unsigned wr_latency_max = 40;
  int unsigned wr_ready_pct = 70;

  u64 cycle = 0;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ===========================================================================
  // Memory and injected errors
  // ===========================================================================
  typedef struct {
    bit         write;
    u64         low;
    u64         high;
    logic [1:0] resp;
  } fault_t;

  logic [7:0] memory[u64];
  fault_t faults[$];

  function automatic logic [7:0] peek(u64 addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  // Errors act on the whole beats a transfer touches, as in the model
  function automatic logic [1:0] fault_resp(bit write, u64 addr, u64 length);
    u64 first;
    u64 last;
    first = addr - (addr % u64'(BEAT_BYTES));
    last  = addr + length;
    last  = last + ((u64'(BEAT_BYTES) - (last % u64'(BEAT_BYTES))) % u64'(BEAT_BYTES));
    foreach (faults[i]) begin
      if (faults[i].write == write && first < faults[i].high && faults[i].low < last) begin
        return faults[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================
  typedef struct {
    logic [31:0]         tag;
    k_t                  k;
    logic [1:0]          memory;
    logic [POLY_W-1:0]   poly_fb;
    logic [POLY_W-1:0]   poly_ff;
    logic                ilv_mode;
    k_t                  f1;
    k_t                  f2;
    logic [E_W-1:0]      e;
    ncb_t                k0;
    logic [MASK_W-1:0]   punct_mask;
    logic [PERIOD_W-1:0] punct_period;
    u64                  in_addr;
    u64                  table_addr;
    u64                  out_addr;
    logic [7:0]          status;
    logic [7:0]          detail;
    logic [7:0]          exp_status;
    logic [7:0]          exp_detail;
    bytes_t              expected;
  } tb_job_t;

  tb_job_t jobs[$];

  // Writes seen per output address, and whether their response returned
  int unsigned write_count[u64];
  int unsigned write_done[u64];

  // ===========================================================================
  // Vector file
  // ===========================================================================
  function automatic bytes_t load_bytes(int fd, u64 addr, bit store);
    int unsigned size;
    int unsigned value;
    string       label;
    bytes_t      data;
    void'($fscanf(fd, " %s %h", label, size));
    data = new[size];
    for (int i = 0; i < int'(size); i++) begin
      void'($fscanf(fd, " %h", value));
      data[i] = 8'(value);
      if (store) memory[addr+u64'(i)] = 8'(value);
    end
    return data;
  endfunction

  function automatic bit read_vectors(string path);
    int    fd;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    forever begin
      if ($fscanf(fd, " %s", word) != 1) break;
      if (word == "end") break;
      if (word == "config") begin
        void'($fscanf(fd, " %d %d %d %d", latency_min, latency_max, ready_pct, gap_pct));
        wr_latency_min = latency_min;
        wr_latency_max = latency_max;
        wr_ready_pct   = ready_pct;
      end else if (word == "write") begin
        void'($fscanf(fd, " %d %d %d", wr_latency_min, wr_latency_max, wr_ready_pct));
      end else if (word == "error") begin
        string  kind;
        fault_t fault;
        void'($fscanf(fd, " %s %h %h %d", kind, fault.low, fault.high, fault.resp));
        fault.write = kind == "w";
        faults.push_back(fault);
      end else if (word == "job") begin
        tb_job_t     job;
        int unsigned out_size;
        bytes_t      scratch;
        void'($fscanf(
            fd,
            " %h %h %h %h %h %h %h %h %h %h %h %h",
            job.tag,
            job.k,
            job.memory,
            job.poly_fb,
            job.poly_ff,
            job.ilv_mode,
            job.f1,
            job.f2,
            job.e,
            job.k0,
            job.punct_mask,
            job.punct_period
        ));
        void'($fscanf(
            fd,
            " %h %h %h %h %h %h %h %h",
            job.in_addr,
            job.table_addr,
            job.out_addr,
            job.status,
            job.detail,
            job.exp_status,
            job.exp_detail,
            out_size
        ));
        scratch      = load_bytes(fd, job.in_addr, 1'b1);
        scratch      = load_bytes(fd, job.table_addr, 1'b1);
        job.expected = load_bytes(fd, job.out_addr, 1'b0);
        if (job.expected.size() != int'(out_size)) return 1'b0;
        jobs.push_back(job);
      end else begin
        return 1'b0;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

endpackage
