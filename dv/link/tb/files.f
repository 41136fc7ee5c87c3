-F ../../../rtl/acf_link.f
../../models/fakeregfile_128x64.v
../checkers/acf_link_tx_buf_chk.sv
../checkers/acf_link_tx_sched_chk.sv
../checkers/acf_link_rx_check_chk.sv
../checkers/acf_link_rx_order_chk.sv
../checkers/acf_link_regs_chk.sv
../checkers/acf_link_cover.sv
-F tb.f
