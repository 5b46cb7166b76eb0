# =============================================================================
# ptd_agu.sby : QPP stream is a conflict-free permutation, K up to 64
# =============================================================================
# Bounded proofs, one task per K and window count. Every task runs to
# FINISH_BY + 2 cycles, and a_finished requires the last beat by FINISH_BY,
# so each whole half-iteration lies inside the bound.

[tasks]
k40_m1
k40_m2
k40_m4
k48_m1
k48_m2
k48_m4
k48_m8
k56_m1
k56_m2
k56_m4
k64_m1
k64_m2
k64_m4
k64_m8

[options]
mode bmc
k40_m1: depth 66
k40_m2: depth 56
k40_m4: depth 51
k48_m1: depth 70
k48_m2: depth 58
k48_m4: depth 52
k48_m8: depth 49
k56_m1: depth 74
k56_m2: depth 60
k56_m4: depth 53
k64_m1: depth 78
k64_m2: depth 62
k64_m4: depth 54
k64_m8: depth 50

[engines]
smtbmc bitwuzla

[script]
k40_m1: read_slang --top ptd_agu_formal -G K_VALUE=40 -G WIN_LOG=0 -G FINISH_BY=64 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k40_m2: read_slang --top ptd_agu_formal -G K_VALUE=40 -G WIN_LOG=1 -G FINISH_BY=54 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k40_m4: read_slang --top ptd_agu_formal -G K_VALUE=40 -G WIN_LOG=2 -G FINISH_BY=49 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k48_m1: read_slang --top ptd_agu_formal -G K_VALUE=48 -G WIN_LOG=0 -G FINISH_BY=68 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k48_m2: read_slang --top ptd_agu_formal -G K_VALUE=48 -G WIN_LOG=1 -G FINISH_BY=56 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k48_m4: read_slang --top ptd_agu_formal -G K_VALUE=48 -G WIN_LOG=2 -G FINISH_BY=50 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k48_m8: read_slang --top ptd_agu_formal -G K_VALUE=48 -G WIN_LOG=3 -G FINISH_BY=47 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k56_m1: read_slang --top ptd_agu_formal -G K_VALUE=56 -G WIN_LOG=0 -G FINISH_BY=72 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k56_m2: read_slang --top ptd_agu_formal -G K_VALUE=56 -G WIN_LOG=1 -G FINISH_BY=58 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k56_m4: read_slang --top ptd_agu_formal -G K_VALUE=56 -G WIN_LOG=2 -G FINISH_BY=51 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k64_m1: read_slang --top ptd_agu_formal -G K_VALUE=64 -G WIN_LOG=0 -G FINISH_BY=76 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k64_m2: read_slang --top ptd_agu_formal -G K_VALUE=64 -G WIN_LOG=1 -G FINISH_BY=60 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k64_m4: read_slang --top ptd_agu_formal -G K_VALUE=64 -G WIN_LOG=2 -G FINISH_BY=52 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
k64_m8: read_slang --top ptd_agu_formal -G K_VALUE=64 -G WIN_LOG=3 -G FINISH_BY=48 ptd_pkg.sv ptd_job_if.sv ptd_dma_rd_if.sv ptd_half_if.sv ptd_addr_if.sv ptd_dma_rd_idle.sv ptd_agu_prep.sv ptd_agu.sv ptd_agu_formal.sv
prep -top ptd_agu_formal

[files]
../rtl/ptd_pkg.sv
../rtl/ptd_job_if.sv
../rtl/ptd_dma_rd_if.sv
../rtl/ptd_half_if.sv
../rtl/ptd_addr_if.sv
../rtl/ptd_dma_rd_idle.sv
../rtl/ptd_agu_prep.sv
../rtl/ptd_agu.sv
ptd_agu_formal.sv
