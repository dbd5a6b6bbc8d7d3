rtl/hh/msv_hh_pkg.sv
rtl/hh/msv_hh_store.sv
rtl/hh/msv_hh_lane.sv
rtl/hh/msv_hh_scalar.sv
rtl/hh/msv_hh.sv
rtl/hh/msv_reflstore.sv
