+incdir+..
+incdir+../../../../rtl/include
../../../models/fakeregfile_128x64.v
../../../../rtl/lib/acf_sync_bit.v
../../../../rtl/mem/acf_ram_2clk.v
../../../../rtl/lane/acf_lane_rx_reset.v
../../../../rtl/lane/acf_lane_cdc_fifo.v
../../checkers/acf_lane_cdc_fifo_chk.sv
tb_lane_cdc_fifo.sv
