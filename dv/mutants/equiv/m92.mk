# m92, aligned flags of the pad above the physical lanes
CHECK_TOP := acf_lane_remap
CHECK_FLIST := rtl/acf_lane.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
