// =============================================================================
// ptd_tb_lint.vlt : Verilator lint waivers of the testbench
// =============================================================================
`verilator_config

// Byte counts are 32-bit and addresses 64-bit, and their sums widen on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"

// Helpers take whole descriptors and records and read a few fields of each
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// The package lists every register, ID and code of the interface, and holds
// the classes that the models share
lint_off -rule UNUSEDPARAM -file "*dv/tb/ptd_tb_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/ptd_tb_pkg.sv"
