+incdir+../../../../rtl/include
../../../models/fakeregfile_128x64.v
../../../../rtl/mem/acf_ram_1r1w.v
../../../../rtl/link/acf_link_rx_order.v
../../checkers/acf_link_rx_order_chk.sv
tb_rx_order.sv
