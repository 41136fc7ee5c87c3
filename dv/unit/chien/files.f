+incdir+../../../rtl/include
../../../rtl/mem/acf_ram_1r1w.v
../../models/fakeregfile_128x64.v
../../../rtl/acf_compact.v
../../../rtl/acf_chien.v
../../../rtl/acf_forney.v
../../checkers/acf_chien_chk.sv
../../checkers/acf_forney_chk.sv
tb_chien.sv
