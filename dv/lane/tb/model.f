+incdir+.
../model/acf_lane_model_pkg.sv
acf_lane_if.sv
acf_lane_tb_pkg.sv
tb_lane_model.sv
