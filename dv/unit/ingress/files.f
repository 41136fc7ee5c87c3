// Ingress unit testbench
+incdir+../../../rtl/include
../../../rtl/acf_compact.v
../../../rtl/acf_ingress.v
../../checkers/acf_ingress_chk.sv
tb_ingress.sv
