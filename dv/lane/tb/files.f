-F ../../../rtl/acf_lane.f
../../models/fakeregfile_128x64.v
../checkers/acf_lane_tx_chk.sv
../checkers/acf_lane_regs_chk.sv
../checkers/acf_lane_rx_stat_chk.sv
../checkers/acf_lane_align_chk.sv
../checkers/acf_lane_deskew_chk.sv
../checkers/acf_lane_remap_chk.sv
../checkers/acf_lane_cdc_fifo_chk.sv
../checkers/acf_lane_rx_reset_chk.sv
-F tb.f
../checkers/acf_lane_edge_chk.sv
