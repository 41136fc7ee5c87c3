[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang acf_ram_1r1w.v acf_ribm.v acf_solver.v acf_formal_solver.sv --top acf_formal_solver
prep -top acf_formal_solver

[files]
../../rtl/include/acf_defs.vh
../../rtl/include/acf_gf.vh
../../rtl/mem/acf_ram_1r1w.v
../../rtl/acf_ribm.v
../../rtl/acf_solver.v
acf_formal_solver.sv
