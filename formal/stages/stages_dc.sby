[tasks]
latency
cover

[options]
latency: mode prove
latency: depth 1
cover: mode cover
cover: depth 40

[engines]
latency: smtbmc bitwuzla
cover: smtbmc yices

[script]
# The secular solver, the vector unit, the operator sets, the result banks and the T buffers
# are cut away, so their outputs are free and only the phase sequencers are left
read_slang -D MSV_K_MAX=4 -D MSV_M_MAX=32 msv_pkg.sv msv_sched_pkg.sv fakeram7_128x64.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv msv_ram_1p_tiled.sv msv_ram_1p.sv msv_ram_1r1w_tiled.sv msv_ram_1r1w.sv msv_fp_pkg.sv msv_fp_add.sv msv_fp_mul.sv msv_fp_cmac.sv msv_fp_div.sv msv_fp_recip.sv msv_fp_sqrt.sv msv_fp_i2f.sv msv_fp_f2i16.sv msv_fp_lane_tree.sv msv_dc_pkg.sv msv_dc_geom.sv msv_dc_geom_ahead.sv msv_dcsec_decode.sv msv_dcvec_decode.sv msv_dc_ops.sv msv_dc_lane_ops.sv msv_dc_seq.sv msv_dcvec_select.sv msv_dcvec_ram.sv msv_dcvec_lane.sv msv_dcvec.sv msv_dcsec_lane.sv msv_dcsec.sv msv_dc_outbank.sv msv_dc_engine.sv msv_dc_tbuf.sv msv_dc.sv msv_dc_formal.sv --top msv_dc_formal --blackboxed-module msv_dcvec --blackboxed-module msv_dcsec --blackboxed-module msv_dc_lane_ops --blackboxed-module msv_dc_outbank --blackboxed-module msv_dc_tbuf
cutpoint -blackbox
prep -top msv_dc_formal

[files]
../../rtl/msv_pkg.sv
../../rtl/msv_sched_pkg.sv
../../rtl/common/fakeram7_128x64.sv
../../rtl/common/fakeram7_256x256.sv
../../rtl/common/fakeram7_256x32.sv
../../rtl/common/fakeram7_64x256.sv
../../rtl/common/fakeregfile_128x64.sv
../../rtl/common/fakeregfile_32x46.sv
../../rtl/common/fakeregfile_64x64.sv
../../rtl/common/msv_ram_1p_tiled.sv
../../rtl/common/msv_ram_1p.sv
../../rtl/common/msv_ram_1r1w_tiled.sv
../../rtl/common/msv_ram_1r1w.sv
../../rtl/fpu/msv_fp_pkg.sv
../../rtl/fpu/msv_fp_add.sv
../../rtl/fpu/msv_fp_mul.sv
../../rtl/fpu/msv_fp_cmac.sv
../../rtl/fpu/msv_fp_div.sv
../../rtl/fpu/msv_fp_recip.sv
../../rtl/fpu/msv_fp_sqrt.sv
../../rtl/fpu/msv_fp_i2f.sv
../../rtl/fpu/msv_fp_f2i16.sv
../../rtl/fpu/msv_fp_lane_tree.sv
../../rtl/dc/msv_dc_pkg.sv
../../rtl/dc/msv_dc_geom.sv
../../rtl/dc/msv_dc_geom_ahead.sv
../../rtl/dc/msv_dcsec_decode.sv
../../rtl/dc/msv_dcvec_decode.sv
../../rtl/dc/msv_dc_ops.sv
../../rtl/dc/msv_dc_lane_ops.sv
../../rtl/dc/msv_dc_seq.sv
../../rtl/dc/msv_dcvec_select.sv
../../rtl/dc/msv_dcvec_ram.sv
../../rtl/dc/msv_dcvec_lane.sv
../../rtl/dc/msv_dcvec.sv
../../rtl/dc/msv_dcsec_lane.sv
../../rtl/dc/msv_dcsec.sv
../../rtl/dc/msv_dc_outbank.sv
../../rtl/dc/msv_dc_engine.sv
../../rtl/dc/msv_dc_tbuf.sv
../../rtl/dc/msv_dc.sv
msv_dc_formal.sv
