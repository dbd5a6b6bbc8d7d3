rtl/msv_pkg.sv
rtl/msv_sched_pkg.sv
-f rtl/fpu/files.f
-f rtl/chan/files.f
-f rtl/hh/files.f
-f rtl/dc/files.f
-f rtl/back/files.f
-f rtl/ctrl/cmd_files.f
-f rtl/ctrl/dma_files.f
rtl/msv_top.sv
