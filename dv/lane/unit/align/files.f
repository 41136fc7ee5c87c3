+incdir+..
+incdir+../../../../rtl/include
../../../../rtl/lane/acf_lane_align.v
../../checkers/acf_lane_align_chk.sv
tb_lane_align.sv
