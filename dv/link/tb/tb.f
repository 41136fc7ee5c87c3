+incdir+.
../model/acf_link_model_pkg.sv
acf_link_tb_if.sv
acf_link_tb_pkg.sv
../tests/acf_link_tests_pkg.sv
../tests/acf_link_tests_errors_pkg.sv
../tests/acf_link_tests_review_pkg.sv
../tests/acf_link_tests_house_pkg.sv
../tests/acf_link_tests_murphi_pkg.sv
../tests/acf_link_tests_restart_pkg.sv
../tests/acf_link_tests_cover_pkg.sv
../tests/acf_link_tests_replay_pkg.sv
tb_link.sv
