`verilator_config
// Constants read by msv_cmd only, unused when msv_regs is linted on its own
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/msv_ctrl_pkg.sv"
// Shared packages, whose constants are not all read by the control plane
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msv_sched_pkg.sv"
