+incdir+.
../model/acf_lane_model_pkg.sv
acf_lane_if.sv
acf_lane_tb_pkg.sv
../tests/acf_lane_tests_pkg.sv
../tests/acf_lane_tests_config_pkg.sv
../tests/acf_lane_tests_house_pkg.sv
../tests/acf_lane_tests_fault_pkg.sv
../tests/acf_lane_tests_clock_pkg.sv
../tests/acf_lane_tests_reset_pkg.sv
tb_lane.sv
