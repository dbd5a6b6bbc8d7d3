rtl/chan/msv_chbuf.sv
rtl/chan/msv_gram_lane.sv
rtl/chan/msv_gram.sv
rtl/chan/msv_ubuild_tree.sv
rtl/chan/msv_ubuild_pack.sv
rtl/chan/msv_ubuild.sv
