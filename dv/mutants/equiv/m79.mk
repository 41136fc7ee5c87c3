# m79, default of the lane register read value
CHECK_TOP := acf_lane_regs
CHECK_FLIST := rtl/acf_lane.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n rx_rst_n
