rtl/common/msv_reset_sync.sv
rtl/common/fakeram7_128x64.sv
rtl/common/fakeram7_2048x39.sv
rtl/common/fakeram7_256x256.sv
rtl/common/fakeram7_256x32.sv
rtl/common/fakeram7_64x256.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/msv_ram_1p_tiled.sv
rtl/common/msv_ram_1p.sv
rtl/common/msv_ram_1r1w_tiled.sv
rtl/common/msv_ram_1r1w.sv
rtl/fpu/msv_fp_pkg.sv
rtl/fpu/msv_fp_add.sv
rtl/fpu/msv_fp_mul.sv
rtl/fpu/msv_fp_cmac.sv
rtl/fpu/msv_fp_div.sv
rtl/fpu/msv_fp_recip.sv
rtl/fpu/msv_fp_sqrt.sv
rtl/fpu/msv_fp_i2f.sv
rtl/fpu/msv_fp_f2i16.sv
rtl/fpu/msv_fp_lane_tree.sv
