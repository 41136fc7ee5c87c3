# m48, width of the scheduler's queue count extension
CHECK_TOP := acf_link_tx_sched
CHECK_FLIST := rtl/acf_link.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
