acf_link_gate.sv
../models/fakeregfile_128x64.v
-F ../link/tb/tb.f
