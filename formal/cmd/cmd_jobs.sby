[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_jobs.sv msv_cmd_jobs_formal.sv --top msv_cmd_jobs_formal
prep -top msv_cmd_jobs_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/ctrl/msv_ctrl_pkg.sv
../../rtl/ctrl/msv_cmd_jobs.sv
msv_cmd_jobs_formal.sv
