rtl/dc/msv_dc_pkg.sv
rtl/dc/msv_dc_geom.sv
rtl/dc/msv_dc_geom_ahead.sv
rtl/dc/msv_dcsec_decode.sv
rtl/dc/msv_dcvec_decode.sv
rtl/dc/msv_dc_ops.sv
rtl/dc/msv_dc_lane_ops.sv
rtl/dc/msv_dc_seq.sv
rtl/dc/msv_dcvec_select.sv
rtl/dc/msv_dcvec_ram.sv
rtl/dc/msv_dcvec_lane.sv
rtl/dc/msv_dcvec.sv
rtl/dc/msv_dcsec_lane.sv
rtl/dc/msv_dcsec.sv
rtl/dc/msv_dc_outbank.sv
rtl/dc/msv_dc_engine.sv
rtl/dc/msv_dc_tbuf.sv
rtl/dc/msv_dc.sv
