+define+ACF_MIN
-F files.f
