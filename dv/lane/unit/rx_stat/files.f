+incdir+..
+incdir+../../../../rtl/include
../../../../rtl/lib/acf_sync_bit.v
../../../../rtl/lane/acf_lane_rx_stat.v
../../checkers/acf_lane_rx_stat_chk.sv
tb_lane_rx_stat.sv
