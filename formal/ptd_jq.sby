# =============================================================================
# ptd_jq.sby : job queue neither loses nor duplicates jobs
# =============================================================================
# Bounded proofs with descriptor and completion rings of 2 and of 4 entries,
# prefetch queues of two descriptors, one checker per ring, and transfers of
# up to two descriptors or records with two in flight.
# The drain check fires DRAIN cycles after the environment turns cooperative,
# so it covers every trace whose cooperative phase starts by depth - DRAIN.

[tasks]
ring2
ring4

[options]
mode bmc
ring2: depth 36
ring4: depth 36

[engines]
smtbmc bitwuzla

[script]
ring2: read_slang --top ptd_jq_formal -G RING_LOG=1 -G CPL_LOG=1 -G DRAIN=30 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_jq_formal_unit.sv ptd_jq_formal.sv
ring4: read_slang --top ptd_jq_formal -G RING_LOG=2 -G CPL_LOG=2 -G DRAIN=30 ptd_pkg.sv ptd_csr_if.sv ptd_dma_rd_if.sv ptd_dma_wr_if.sv ptd_job_if.sv ptd_ram_1r1w.sv ptd_jq_fetch.sv ptd_jq_ring.sv ptd_jq_qpp.sv ptd_jq_check.sv ptd_jq_complete.sv ptd_jq_irq.sv ptd_job_queue.sv ptd_jq_formal_unit.sv ptd_jq_formal.sv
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
