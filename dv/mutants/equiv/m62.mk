# m62, width of the order unit's one-hot slot
CHECK_TOP := acf_link_rx_order
CHECK_FLIST := rtl/acf_link.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
