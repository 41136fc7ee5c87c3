-F ../../rtl/acf.f
../models/fakeregfile_128x64.v
../checkers/acf_ingress_chk.sv
../checkers/acf_syndrome_chk.sv
../checkers/acf_solver_chk.sv
../checkers/acf_chien_chk.sv
../checkers/acf_forney_chk.sv
../checkers/acf_corrector_chk.sv
../checkers/acf_encoder_chk.sv
../checkers/acf_regs_chk.sv
../checkers/acf_rx_chk.sv
-F tb.f
