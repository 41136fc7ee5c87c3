acf_link_gate.sv
../models/fakeregfile_128x64.v
tb_link_reset_x.sv
