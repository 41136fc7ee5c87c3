+incdir+../../../../rtl/include
../../../../rtl/lane/acf_lane_deskew.v
../../checkers/acf_lane_deskew_chk.sv
tb_lane_deskew.sv
