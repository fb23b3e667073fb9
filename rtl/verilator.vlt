`verilator_config

// The package carries the whole register map and format table, shared with
// the C header and the testbench, so some constants have no RTL reader.
lint_off -rule UNUSEDPARAM -file "*/bdl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bdl_solver_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bdl_solver_taps_pkg.sv"
