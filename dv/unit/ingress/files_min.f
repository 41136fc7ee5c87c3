// Ingress unit testbench, build with the four features removed
-F files.f
-GERASURE_EN=0
-GENCODER_EN=0
-GDETECT_EN=0
-GHISTOGRAM_EN=0
