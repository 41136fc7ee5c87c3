+incdir+../../../../rtl/include
../../../../rtl/link/acf_link_crc.v
../../../../rtl/link/acf_link_tx_sched.v
../../checkers/acf_link_tx_sched_chk.sv
tb_link_tx_sched.sv
