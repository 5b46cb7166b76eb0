# =============================================================================
# ptd_jq.sby : job queue neither loses nor duplicates jobs
# =============================================================================
# Bounded proofs with descriptor and completion rings of 2 and of 4 entries,
# prefetch queues of two descriptors, one checker per ring, and transfers of
# up to two descriptors or records with two in flight.
#
# The environment is free for up to CALM_BY cycles after reset and then turns
# cooperative. Every job pending at that point must have retired, and CONS
# reached PROD, within DRAIN_FIRST + DRAIN_NEXT (n - 1) cycles for n pending
# jobs. The bound is derived from the stage latencies of the cooperative
# environment, in cycles:
#
#   dropped beats of a discarded read    8   one transfer of two descriptors
#   new read, request to fourth beat     6
#   reader, start to assembly            6   four row reads and the capture
#   check                                3   K fails, so the QPP test is skipped
#   path, accept and offer               2
#   record take, write and CPL_PROD      8
#   rewrite after a failed response      7   responses in flight, then retry
#   DRAIN_FIRST                         40
#
# Further jobs follow at one per completion round trip (DRAIN_NEXT = 8), as
# the two-entry completion ring holds a single record and fetch delivers a
# descriptor every four beats. The partial-burst timeout (QUIET_CYCLES) does
# not add to the bound. A partial burst waits only for the write in flight,
# which a cooperative environment answers within the record term above, and
# then starts at once.
#
# Descriptor fields are fixed at zero, so every check fails K in three cycles
# and the QPP test, up to 30 cycles, never runs. Its latency belongs to
# the checker, which is tested on its own, and ordering and flow control do not
# depend on the outcome of a check.
#
# The drain check covers every trace whose bound ends within the depth. At
# ring2, depth 80 covers up to four pending jobs when the environment turns
# cooperative at the latest step and five at the earliest. At ring4, depth 64
# covers three pending jobs at any step.

[tasks]
ring2
ring4

[options]
mode bmc
ring2: depth 80
ring4: depth 64

[engines]
abc bmc3

[script]
ring2: read_slang --top ptd_jq_formal -G RING_LOG=1 -G CPL_LOG=1 -G CALM_BY=6 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_jq_formal_unit.sv ptd_jq_formal.sv
ring4: read_slang --top ptd_jq_formal -G RING_LOG=2 -G CPL_LOG=2 -G CALM_BY=3 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_jq_formal_unit.sv ptd_jq_formal.sv
prep -top ptd_jq_formal

[files]
../rtl/ptd_pkg.sv
../rtl/ptd_csr_if.sv
../rtl/ptd_dma_rd_if.sv
../rtl/ptd_dma_wr_if.sv
../rtl/ptd_job_if.sv
../rtl/ptd_ram_1r1w.sv
../rtl/ptd_jq_fetch.sv
../rtl/ptd_jq_ring.sv
../rtl/ptd_jq_qpp.sv
../rtl/ptd_jq_check.sv
../rtl/ptd_jq_complete.sv
../rtl/ptd_jq_irq.sv
../rtl/ptd_job_queue.sv
ptd_jq_formal_unit.sv
ptd_jq_formal.sv
