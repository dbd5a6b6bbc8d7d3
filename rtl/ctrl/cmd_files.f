rtl/ctrl/msv_ctrl_pkg.sv
rtl/ctrl/msv_regs.sv
rtl/ctrl/msv_cmd_time.sv
rtl/ctrl/msv_cmd_fetch.sv
rtl/ctrl/msv_cmd_calc.sv
rtl/ctrl/msv_cmd_admit.sv
rtl/ctrl/msv_cmd_exports.sv
rtl/ctrl/msv_cmd_jobs.sv
rtl/ctrl/msv_cmd.sv
