[tasks]
sched
cover

[options]
sched: mode prove
sched: depth 8
cover: mode cover
cover: depth 8

[engines]
sched: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_calc_formal.sv --top msv_cmd_calc_formal
prep -top msv_cmd_calc_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/ctrl/msv_ctrl_pkg.sv
../../rtl/ctrl/msv_cmd_calc.sv
msv_cmd_calc_formal.sv
