+incdir+../../../../rtl/include
../../../../rtl/link/acf_link_crc.v
../../../../rtl/link/acf_link_rx_check.v
../../checkers/acf_link_rx_check_chk.sv
tb_link_rx_check.sv
