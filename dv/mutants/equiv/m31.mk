# m31, default of the ingress erasure record descriptor
CHECK_TOP := acf_ingress
CHECK_FLIST := rtl/acf.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
