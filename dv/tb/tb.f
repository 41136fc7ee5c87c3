../model/acf_model_pkg.sv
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
