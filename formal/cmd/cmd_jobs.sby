# Job table proofs at K_MAX = 4, one task per group of assertions. Depth 20: a job with all
# three exports takes about 13 cycles from its decision to its record (prefetch request, read
# data, release, stage pulses, three export requests and responses, record write), so two
# jobs retire in order, and a ninth decision that reuses a freed slot is made from cycle 9 on.
[tasks]
order
jobs
cover

[options]
order: mode bmc
order: depth 20
jobs: mode bmc
jobs: depth 20
cover: mode cover
cover: depth 12

[engines]
order: abc bmc3
jobs: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_JOBS=0 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_exports.sv msv_cmd_jobs.sv msv_cmd_jobs_formal.sv --top msv_cmd_jobs_formal
jobs: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_ORDER=0 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_exports.sv msv_cmd_jobs.sv msv_cmd_jobs_formal.sv --top msv_cmd_jobs_formal
cover: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_ORDER=0 -G CHECK_JOBS=0 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_exports.sv msv_cmd_jobs.sv msv_cmd_jobs_formal.sv --top msv_cmd_jobs_formal
prep -top msv_cmd_jobs_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/ctrl/msv_ctrl_pkg.sv
../../rtl/ctrl/msv_cmd_exports.sv
../../rtl/ctrl/msv_cmd_jobs.sv
msv_cmd_jobs_formal.sv
