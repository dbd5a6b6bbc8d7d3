# The steps task has no reset and no initial state, so its one cycle covers every state of the
# calculator. The first answer comes in cycle 15, 14 cycles after a request in cycle 1, and the
# answer to a request that follows a flushed one in cycle 17, so the cover task runs to depth 24.
[tasks]
steps
sched
cover

[options]
steps: mode bmc
steps: depth 1
sched: mode prove
sched: depth 8
cover: mode cover
cover: depth 24

[engines]
steps: smtbmc yices
sched: smtbmc yices
cover: smtbmc yices

[script]
steps: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_STEPS=1 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_calc_formal.sv --top msv_cmd_calc_formal
sched: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_calc_formal.sv --top msv_cmd_calc_formal
cover: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_calc_formal.sv --top msv_cmd_calc_formal
prep -top msv_cmd_calc_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/ctrl/msv_ctrl_pkg.sv
../../rtl/ctrl/msv_cmd_calc.sv
msv_cmd_calc_formal.sv
