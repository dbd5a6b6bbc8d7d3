`verilator_config
// The package holds the specification's formats and latencies, and not every constant is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/msv_pkg.sv"
// Bound checkers read rst_n in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
// The synchronizer flops are reset asynchronously and released by clock, which is their purpose
lint_off -rule SYNCASYNCNET -file "*rtl/common/msv_reset_sync.sv"
// Operator valid outputs whose timing the stage sequencers already fix; the stages never read them
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/msv_gram.sv" -match "*i2f_*_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/msv_ubuild.sv" -match "*_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hh/msv_hh.sv" -match "*row_op_valid*"
// Operator package constants, not every operator needs every one
lint_off -rule UNUSEDPARAM -file "*rtl/fpu/msv_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/msv_dma_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msv_sched_pkg.sv"
