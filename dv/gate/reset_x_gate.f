acf_top_gate.sv
../models/fakeregfile_128x64.v
tb_reset_x.sv
