[tasks]
latency
cover

[options]
latency: mode prove
cover: mode cover
cover: depth 60

[engines]
latency: abc pdr
cover: smtbmc yices

[script]
read_slang -D MSV_K_MAX=8 -D MSV_M_MAX=16 msv_pkg.sv msv_sched_pkg.sv msv_fp_pkg.sv msv_fp_add.sv msv_fp_mul.sv msv_fp_cmac.sv msv_fp_sqrt.sv msv_fp_recip.sv msv_fp_lane_tree.sv msv_fp_div.sv msv_ram_1r1w.sv msv_ram_1r1w_tiled.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv msv_back_sort.sv msv_back_sigma.sv msv_back_lane.sv msv_back_store.sv msv_back.sv  msv_back_formal.sv --top msv_back_formal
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
