`verilator_config
// The package holds the specification's formats and latencies, and not every constant is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
