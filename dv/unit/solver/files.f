+incdir+../../../rtl/include
../../../rtl/mem/acf_ram_1r1w.v
../../models/fakeregfile_128x64.v
../../../rtl/acf_ribm.v
../../../rtl/acf_solver.v
../../checkers/acf_solver_chk.sv
tb_solver.sv
