+incdir+../../../rtl/include
../../../rtl/acf_syndrome.v
../../checkers/acf_syndrome_chk.sv
tb_syndrome.sv
