# Admission proofs at K_MAX = 4. From reset the first job is admitted in cycle 18 (selection,
# 14 cycles of the calculator, the check of higher heads, commit), and the second one in cycle
# 36 at the earliest. The reservation proof runs to depth 37 so that the second admission is
# checked against the first one's reservations. The schedule proof stops at depth 19, the
# first admission, and assumes what the calculator's steps task proves.
[tasks]
admit
sched
cover

[options]
admit: mode bmc
admit: depth 37
sched: mode bmc
sched: depth 19
cover: mode cover
cover: depth 37

[engines]
admit: abc bmc3
sched: smtbmc yices
cover: smtbmc yices

[script]
admit: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_SCHED=0 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_admit.sv msv_cmd_admit_formal.sv --top msv_cmd_admit_formal
sched: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_RESV=0 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_admit.sv msv_cmd_admit_formal.sv --top msv_cmd_admit_formal
cover: read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 -G CHECK_SCHED=0 -G CHECK_RESV=0 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_calc.sv msv_cmd_admit.sv msv_cmd_admit_formal.sv --top msv_cmd_admit_formal
prep -top msv_cmd_admit_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/ctrl/msv_ctrl_pkg.sv
../../rtl/ctrl/msv_cmd_calc.sv
../../rtl/ctrl/msv_cmd_admit.sv
msv_cmd_admit_formal.sv
