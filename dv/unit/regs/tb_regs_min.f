-F tb_regs.f
-GERASURE_EN=0
-GENCODER_EN=0
-GDETECT_EN=0
-GHISTOGRAM_EN=0
