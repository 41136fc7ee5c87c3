-F ../../rtl/acf_link.f
../models/fakeregfile_128x64.v
tb_link_reset_x.sv
