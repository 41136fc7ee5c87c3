# m30, ones in the spare columns of the register-file macros
CHECK_TOP := acf_corrector
CHECK_FLIST := rtl/acf.f
CHECK_CLOCKS := clk
CHECK_RESETS := rst_n
