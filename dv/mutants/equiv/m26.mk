# m26, width of the corrector's group error count extension
CHECK_TOP := acf_corrector
CHECK_FLIST := rtl/acf.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
