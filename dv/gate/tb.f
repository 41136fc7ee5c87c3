acf_top_gate.sv
../models/fakeregfile_128x64.v
-F ../tb/tb.f
