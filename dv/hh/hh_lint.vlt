`verilator_config
// The unit lint elaborates msv_hh alone, so shared parameters look unused here, and the
// package helpers read only some fields of their arguments by design
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msv_sched_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msv_pkg.sv"
// The FP operators and RAM wrappers are linted by fpu-lint, which owns their findings
lint_off -file "*rtl/fpu/*"
lint_off -file "*rtl/common/*"
