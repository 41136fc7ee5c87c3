+incdir+include
lib/acf_sync_bit.v
mem/acf_ram_2clk.v
lane/acf_lane_rx_reset.v
lane/acf_lane_tx.v
lane/acf_lane_regs.v
lane/acf_lane_rx_stat.v
lane/acf_lane_align.v
lane/acf_lane_deskew.v
lane/acf_lane_remap.v
lane/acf_lane_cdc_fifo.v
lane/acf_lane.v
