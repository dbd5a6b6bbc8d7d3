`verilator_config
// The shared packages serve every unit, and one unit's lint sees only its own use of them
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msv_sched_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msv_pkg.sv"
// The bound checkers read rst_n in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/dc/msv_*.sv" -match "*rst_n*"
// The FP operator library and the RAM wrappers have their own lint target
lint_off -file "*rtl/fpu/*"
lint_off -file "*rtl/common/*"
