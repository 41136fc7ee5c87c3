+incdir+../../../../rtl/include
../../../../rtl/lane/acf_lane_remap.v
../../checkers/acf_lane_remap_chk.sv
tb_lane_remap.sv
