# =============================================================================
# ptd_siso_engine.sby : engine raises done only while busy
# =============================================================================
# The k-induction closes at depth 2 with the invariants of the harness.

[tasks]
done_busy

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top ptd_formal_siso_engine ptd_pkg.sv ptd_siso_pkg.sv ptd_siso_labels.sv ptd_siso_bmu.sv ptd_siso_acs4.sv ptd_siso_fwd.sv ptd_siso_bwd.sv ptd_siso_swbuf.sv ptd_siso_llr.sv ptd_siso_scale.sv ptd_siso_engine.sv ptd_formal_calm.sv ptd_formal_siso_engine.sv
hierarchy -top ptd_formal_siso_engine
prep -top ptd_formal_siso_engine
memory_map
opt -full

[files]
../rtl/ptd_pkg.sv
../rtl/ptd_siso_pkg.sv
../rtl/ptd_siso_labels.sv
../rtl/ptd_siso_bmu.sv
../rtl/ptd_siso_acs4.sv
../rtl/ptd_siso_fwd.sv
../rtl/ptd_siso_bwd.sv
../rtl/ptd_siso_swbuf.sv
../rtl/ptd_siso_llr.sv
../rtl/ptd_siso_scale.sv
../rtl/ptd_siso_engine.sv
ptd_formal_calm.sv
ptd_formal_siso_engine.sv
