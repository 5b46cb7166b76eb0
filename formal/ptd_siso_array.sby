# =============================================================================
# ptd_siso_array.sby : SISO array with stub engines, run end
# =============================================================================
# The k-induction closes at depth 8 with the invariants of the harness. The
# stub leaves its outputs undriven, and they are made free inputs before the
# front end's constants can fold them.

[tasks]
stall

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top ptd_siso_array_formal ptd_pkg.sv ptd_array_pkg.sv ptd_siso_pkg.sv ptd_half_if.sv ptd_siso_ctl_if.sv ptd_llr_rd_if.sv ptd_ext_rd_if.sv ptd_ext_wr_if.sv ptd_ram_1r1w.sv ptd_array_fetch.sv ptd_array_pool.sv ptd_array_rowbuf.sv ptd_array_tail.sv ptd_siso_array.sv ptd_siso_array_flat.sv ptd_siso_engine_stub.sv ptd_formal_calm.sv ptd_siso_array_formal.sv
hierarchy -top ptd_siso_array_formal
setundef -undriven -anyseq
prep -top ptd_siso_array_formal
memory_map
opt -full

[files]
../rtl/ptd_pkg.sv
../rtl/ptd_array_pkg.sv
../rtl/ptd_siso_pkg.sv
../rtl/ptd_half_if.sv
../rtl/ptd_siso_ctl_if.sv
../rtl/ptd_llr_rd_if.sv
../rtl/ptd_ext_rd_if.sv
../rtl/ptd_ext_wr_if.sv
../rtl/ptd_ram_1r1w.sv
../rtl/ptd_array_fetch.sv
../rtl/ptd_array_pool.sv
../rtl/ptd_array_rowbuf.sv
../rtl/ptd_array_tail.sv
../rtl/ptd_siso_array.sv
../syn/ptd_siso_array_flat.sv
ptd_siso_engine_stub.sv
ptd_formal_calm.sv
ptd_siso_array_ports.svh
ptd_siso_array_formal.sv
