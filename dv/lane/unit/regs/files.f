+incdir+..
+incdir+../../../../rtl/include
../../../../rtl/lib/acf_sync_bit.v
../../../../rtl/lane/acf_lane_rx_reset.v
../../../../rtl/lane/acf_lane_regs.v
../../checkers/acf_lane_regs_chk.sv
tb_lane_regs.sv
