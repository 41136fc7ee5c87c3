-F files.f
-GFCR=1
