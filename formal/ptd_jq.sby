# =============================================================================
# ptd_jq.sby : job queue proofs, split at the job tokens
# =============================================================================
# The fetch tasks are k-induction proofs, which close at depth 3 with the
# invariants of ptd_jq_formal. The other bounded depths are limited by run
# time. Registers without a reset start at zero, which drops the unread
# descriptor bits from the model. cpl4 holds the completion writer's jobs-ahead
# input high, as in a long stream, and the completion tasks on a ring of two
# leave it free.
#
# SymbiYosys runs pdr with -l, whose anytime schedule gives each property a
# time slice, so the search and its run time depend on the machine load. The
# second -l turns the schedule off, and the search is the same in every run.

[tasks]
fetch2
fetch4
cpl2
cpl4
fetch_live2
cpl_live2

[options]
fetch2: mode prove
fetch2: depth 3
fetch4: mode prove
fetch4: depth 3
cpl2: mode prove
cpl4: mode bmc
cpl4: depth 25
fetch_live2: mode bmc
fetch_live2: depth 60
cpl_live2: mode prove

[engines]
fetch2: smtbmc yices
fetch4: smtbmc yices
cpl2: abc pdr -l
cpl4: abc bmc3
fetch_live2: abc bmc3
cpl_live2: abc pdr -l

[script]
fetch2: read_slang --top ptd_jq_formal -G RING_LOG=1 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp_stub.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_formal_calm.sv ptd_jq_formal.sv
fetch4: read_slang --top ptd_jq_formal -G RING_LOG=2 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp_stub.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_formal_calm.sv ptd_jq_formal.sv
fetch_live2: read_slang --top ptd_jq_formal -G RING_LOG=1 -G LIVE=1 -G CALM_BY=6 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp_stub.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_formal_calm.sv ptd_jq_formal.sv
cpl2: read_slang --top ptd_jq_cpl_formal -G CPL_LOG=1 ptd_pkg.sv ptd_dma_wr_if.sv ptd_ram_1r1w.sv ptd_jq_complete.sv ptd_formal_calm.sv ptd_jq_cpl_formal.sv
cpl4: read_slang --top ptd_jq_cpl_formal -G CPL_LOG=2 -G AHEAD_HIGH=1 ptd_pkg.sv ptd_dma_wr_if.sv ptd_ram_1r1w.sv ptd_jq_complete.sv ptd_formal_calm.sv ptd_jq_cpl_formal.sv
cpl_live2: read_slang --top ptd_jq_cpl_formal -G CPL_LOG=1 -G LIVE=1 ptd_pkg.sv ptd_dma_wr_if.sv ptd_ram_1r1w.sv ptd_jq_complete.sv ptd_formal_calm.sv ptd_jq_cpl_formal.sv
hierarchy
proc
setundef -anyseq w:*free_stop %ci1 c:* %i
prep
memory_map
opt -full
setundef -zero -init
opt -full

[files]
../rtl/ptd_pkg.sv
../rtl/ptd_csr_if.sv
../rtl/ptd_dma_rd_if.sv
../rtl/ptd_dma_wr_if.sv
../rtl/ptd_job_if.sv
../rtl/ptd_ram_1r1w.sv
../rtl/ptd_jq_fetch.sv
../rtl/ptd_jq_ring.sv
ptd_jq_qpp_stub.sv
../rtl/ptd_jq_check.sv
../rtl/ptd_jq_complete.sv
../rtl/ptd_jq_irq.sv
../rtl/ptd_job_queue.sv
ptd_formal_calm.sv
ptd_jq_formal.sv
ptd_jq_cpl_formal.sv
