# Descriptor fetch proofs at K_MAX = 4. Depth 16: one descriptor read is outstanding at a
# time and a head fills three cycles after its grant, so about seven descriptors are taken,
# every ring's head can be taken and refilled, and records return their slots.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=8 msv_pkg.sv msv_sched_pkg.sv msv_ctrl_pkg.sv msv_cmd_fetch.sv msv_cmd_fetch_formal.sv --top msv_cmd_fetch_formal
prep -top msv_cmd_fetch_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/ctrl/msv_ctrl_pkg.sv
../../rtl/ctrl/msv_cmd_fetch.sv
msv_cmd_fetch_formal.sv
