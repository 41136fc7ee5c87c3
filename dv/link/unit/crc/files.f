../../../../rtl/link/acf_link_crc.v
tb_link_crc.sv
