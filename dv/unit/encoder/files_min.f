-F files.f
-GENCODER_EN=0
