# m77, reset value of the remap decode stage's start of codeword
CHECK_TOP := acf_lane_remap_written
CHECK_FLIST := rtl/acf_lane.f
CHECK_WRAPPER := dv/mutants/equiv/acf_lane_remap_written.v
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
