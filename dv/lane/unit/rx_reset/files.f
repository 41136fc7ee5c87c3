+incdir+..
../../../../rtl/lib/acf_sync_bit.v
../../../../rtl/lane/acf_lane_rx_reset.v
../../checkers/acf_lane_rx_reset_chk.sv
tb_lane_rx_reset.sv
