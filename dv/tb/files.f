-F ../../rtl/acf.f
../models/fakeregfile_128x64.v
../model/acf_model_pkg.sv
../checkers/acf_ingress_chk.sv
../checkers/acf_syndrome_chk.sv
../checkers/acf_solver_chk.sv
../checkers/acf_chien_chk.sv
../checkers/acf_forney_chk.sv
../checkers/acf_corrector_chk.sv
../checkers/acf_encoder_chk.sv
../checkers/acf_regs_chk.sv
../checkers/acf_rx_chk.sv
+incdir+.
acf_tb_if.sv
acf_tb_pkg.sv
acf_tb_port_cover.sv
../tests/acf_top_tests_pkg.sv
../tests/acf_top_tests_modes_pkg.sv
../tests/acf_top_tests_stress_pkg.sv
../tests/acf_top_tests_replay_pkg.sv
../tests/acf_top_tests_cover_pkg.sv
tb_top.sv
