`verilator_config

// Lines of the checkers and of the RAM simulation model are not measured, and
// leaving them uninstrumented keeps the suite fast. Cover statements of the
// cover modules stay on.
coverage_off -file "*dv/checkers/*_chk.sv"
coverage_off -file "*rtl/sim/*"
