-F ../../rtl/acf.f
../models/fakeregfile_128x64.v
tb_reset_x.sv
