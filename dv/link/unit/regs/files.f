+incdir+../../../../rtl/include
../../../../rtl/link/acf_link_regs.v
../../checkers/acf_link_regs_chk.sv
tb_link_regs.sv
