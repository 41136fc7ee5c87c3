# m88, pad symbols above the data lanes
CHECK_TOP := acf_lane_tx
CHECK_FLIST := rtl/acf_lane.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
