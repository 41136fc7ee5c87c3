+incdir+..
+incdir+../../../../rtl/include
../../../../rtl/lane/acf_lane_tx.v
../../checkers/acf_lane_tx_chk.sv
tb_lane_tx.sv
