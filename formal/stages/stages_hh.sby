[tasks]
latency
cover

[options]
latency: mode prove
latency: depth 2
cover: mode cover
cover: depth 90

[engines]
latency: smtbmc yices
cover: smtbmc yices

[script]
# The lanes, the scalar chain, the working store, the lane tree and the FP operators are cut
# away, so their outputs are free and only the step sequencer is left
read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=32 msv_pkg.sv msv_sched_pkg.sv msv_fp_pkg.sv msv_fp_add.sv msv_fp_mul.sv msv_fp_cmac.sv msv_fp_sqrt.sv msv_fp_recip.sv msv_fp_div.sv msv_fp_lane_tree.sv msv_ram_1r1w.sv msv_ram_1r1w_tiled.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv msv_hh_pkg.sv msv_hh_store.sv msv_hh_lane.sv msv_hh_scalar.sv msv_hh.sv msv_hh_formal.sv --top msv_hh_formal --blackboxed-module msv_hh_store --blackboxed-module msv_hh_lane --blackboxed-module msv_hh_scalar --blackboxed-module msv_fp_lane_tree --blackboxed-module msv_fp_add --blackboxed-module msv_fp_mul --blackboxed-module msv_fp_cmac --blackboxed-module msv_fp_sqrt --blackboxed-module msv_fp_recip --blackboxed-module msv_fp_div
cutpoint -blackbox
prep -top msv_hh_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/fpu/msv_fp_pkg.sv
../../rtl/fpu/msv_fp_add.sv
../../rtl/fpu/msv_fp_mul.sv
../../rtl/fpu/msv_fp_cmac.sv
../../rtl/fpu/msv_fp_sqrt.sv
../../rtl/fpu/msv_fp_recip.sv
../../rtl/fpu/msv_fp_div.sv
../../rtl/fpu/msv_fp_lane_tree.sv
../../rtl/common/msv_ram_1r1w.sv
../../rtl/common/msv_ram_1r1w_tiled.sv
../../rtl/common/fakeregfile_128x64.sv
../../rtl/common/fakeregfile_32x46.sv
../../rtl/common/fakeregfile_64x64.sv
../../rtl/hh/msv_hh_pkg.sv
../../rtl/hh/msv_hh_store.sv
../../rtl/hh/msv_hh_lane.sv
../../rtl/hh/msv_hh_scalar.sv
../../rtl/hh/msv_hh.sv
msv_hh_formal.sv
