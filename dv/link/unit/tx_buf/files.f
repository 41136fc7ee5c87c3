+incdir+../../../../rtl/include
../../../models/fakeregfile_128x64.v
../../../../rtl/mem/acf_ram_1r1w.v
../../../../rtl/link/acf_link_tx_buf.v
../../checkers/acf_link_tx_buf_chk.sv
tb_link_tx_buf.sv
