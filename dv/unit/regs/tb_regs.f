+incdir+../../../rtl/include
../../../rtl/acf_reg_counter.v
../../../rtl/acf_regs.v
../../checkers/acf_regs_chk.sv
tb_regs.sv
