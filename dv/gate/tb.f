+incdir+../tb
acf_top_gate.sv
../models/fakeregfile_128x64.v
../model/acf_model_pkg.sv
../tb/acf_tb_if.sv
../tb/acf_tb_pkg.sv
../tests/acf_top_tests_pkg.sv
../tests/acf_top_tests_modes_pkg.sv
../tests/acf_top_tests_stress_pkg.sv
../tb/tb_top.sv
