// =============================================================================
// ptd_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package and interfaces are shared by both builds and the testbenches,
// so some constants and interface signals are unused in one build
lint_off -rule UNUSEDPARAM -file "*/ptd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/ptd_*_if.sv"
