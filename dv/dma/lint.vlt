`verilator_config
// Shared package constants and helpers serve every unit, so most are unused in any one build
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/msv_dma_pkg.sv"
