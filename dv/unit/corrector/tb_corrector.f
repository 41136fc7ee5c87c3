+incdir+../../../rtl/include
../../../rtl/mem/acf_ram_1r1w.v
../../models/fakeregfile_128x64.v
../../../rtl/acf_corrector.v
../../checkers/acf_corrector_chk.sv
tb_corrector.sv
