`verilator_config
// The package holds the specification's formats and latencies, and not every constant is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
// Bound checkers read rst_n in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -match "*rst_n*"
