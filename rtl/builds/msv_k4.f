+define+MSV_M_MAX=32
+define+MSV_K_MAX=4
-f rtl/msv_files.f
