rtl/back/msv_back_sort.sv
rtl/back/msv_back_sigma.sv
rtl/back/msv_back_lane.sv
rtl/back/msv_back_store.sv
rtl/back/msv_back.sv
