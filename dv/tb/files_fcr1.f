+define+ACF_FCR=1
-F files.f
