acf_model_pkg.sv
tb_model.sv
