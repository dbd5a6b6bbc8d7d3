+define+MSV_M_MAX=128
+define+MSV_K_MAX=8
-f rtl/msv_files.f
