// =============================================================================
// ptd_formal_lint.vlt : Verilator lint waivers of the proof harnesses
// =============================================================================
`verilator_config

// Harness registers start from their declared values, because a proof has
// no reset of its own before the one the harness drives
lint_off -rule PROCASSINIT -file "*formal/*"

// Harnesses leave unread the outputs and fields that their proofs do not
// speak of
lint_off -rule UNUSEDSIGNAL -file "*formal/*"

// These signals are read only by the bound checkers, which the proofs leave out
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptd_job_queue.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptd_siso_array.sv"

// The engine package also serves the units that a proof leaves out
lint_off -rule UNUSEDPARAM -file "*rtl/ptd_siso_pkg.sv"

// The stub stands in for ptd_jq_qpp under its name, and the proof script
// turns its undriven free_stop into a free input
lint_off -rule DECLFILENAME -file "*formal/ptd_jq_qpp_stub.sv"
lint_off -rule UNDRIVEN -file "*formal/ptd_jq_qpp_stub.sv"

// The engine stub stands in for ptd_siso_engine in the same way, and its
// outputs are free inputs of the run-end proof or driven by the array miter
lint_off -rule DECLFILENAME -file "*formal/ptd_siso_engine_stub.sv"
lint_off -rule UNDRIVEN -file "*formal/ptd_siso_engine_stub.sv"

// The stubs of the array miter stand in for their units in the same way,
// and the harness drives their outputs
lint_off -rule DECLFILENAME -file "*formal/ptd_array_*_stub.sv"

// The array package also serves the units that the stubs replace
lint_off -rule UNUSEDPARAM -file "*rtl/ptd_array_pkg.sv"

// The engine harness leaves open the engine outputs its checks do not read
lint_off -rule PINCONNECTEMPTY -file "*formal/ptd_formal_siso_engine.sv"
