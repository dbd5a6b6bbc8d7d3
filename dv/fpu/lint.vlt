`verilator_config

// The shared package holds constants and helpers for every unit, so a
// single unit leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msv_pkg.sv"

// Operator package constants, not every operator needs every one
lint_off -rule UNUSEDPARAM -file "*rtl/fpu/msv_fp_pkg.sv"
