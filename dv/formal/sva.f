+incdir+../../rtl/include
../../rtl/mem/acf_ram_1r1w.v
../../rtl/acf_compact.v
../../rtl/acf_ingress.v
../../rtl/acf_syndrome.v
../../rtl/acf_ribm.v
../../rtl/acf_solver.v
../../rtl/acf_chien.v
../../rtl/acf_forney.v
../../rtl/acf_corrector.v
../../rtl/acf_rx.v
../checkers/acf_rx_chk.sv
acf_formal_sva.sv
tb_formal_sva.sv
