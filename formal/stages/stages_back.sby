[tasks]
latency
cover

[options]
latency: mode prove
latency: depth 2
cover: mode cover
cover: depth 40

[engines]
latency: smtbmc yices
cover: smtbmc yices

[script]
# The FP operators, the sort, the singular values, the row lanes and the lane store are cut
# away, so their outputs are free and only the sequencer is left
read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=32 msv_pkg.sv msv_sched_pkg.sv msv_fp_pkg.sv msv_fp_add.sv msv_fp_mul.sv msv_fp_cmac.sv msv_fp_sqrt.sv msv_fp_recip.sv msv_fp_lane_tree.sv msv_fp_div.sv msv_ram_1r1w.sv msv_ram_1r1w_tiled.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv msv_back_sort.sv msv_back_sigma.sv msv_back_lane.sv msv_back_store.sv msv_back.sv msv_back_formal.sv --top msv_back_formal --blackboxed-module msv_back_sort --blackboxed-module msv_back_sigma --blackboxed-module msv_back_lane --blackboxed-module msv_back_store --blackboxed-module msv_fp_lane_tree --blackboxed-module msv_fp_mul --blackboxed-module msv_fp_cmac --blackboxed-module msv_fp_add
cutpoint -blackbox
prep -top msv_back_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/fpu/msv_fp_pkg.sv
../../rtl/fpu/msv_fp_add.sv
../../rtl/fpu/msv_fp_mul.sv
../../rtl/fpu/msv_fp_cmac.sv
../../rtl/fpu/msv_fp_sqrt.sv
../../rtl/fpu/msv_fp_recip.sv
../../rtl/fpu/msv_fp_lane_tree.sv
../../rtl/fpu/msv_fp_div.sv
../../rtl/common/msv_ram_1r1w.sv
../../rtl/common/msv_ram_1r1w_tiled.sv
../../rtl/common/fakeregfile_128x64.sv
../../rtl/common/fakeregfile_32x46.sv
../../rtl/common/fakeregfile_64x64.sv
../../rtl/back/msv_back_sort.sv
../../rtl/back/msv_back_sigma.sv
../../rtl/back/msv_back_lane.sv
../../rtl/back/msv_back_store.sv
../../rtl/back/msv_back.sv
msv_back_formal.sv
