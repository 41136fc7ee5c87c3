[tasks]
order
detect

[options]
mode bmc
order: depth 50
detect: depth 20

[engines]
abc bmc3

[script]
order: read_slang -G INPUT_CYCLES=10 -G FIXED_CODE=1 -G FREE_DATA=0 -G FREE_ERASE=0 -G DETECT_ONLY=0 acf_ram_1r1w.v acf_compact.v acf_ingress.v acf_syndrome.v acf_ribm.v acf_solver.v acf_chien.v acf_forney.v acf_corrector.v acf_rx.v acf_formal_rx.sv --top acf_formal_rx
detect: read_slang -G INPUT_CYCLES=10 -G FIXED_CODE=1 -G FREE_DATA=1 -G FREE_ERASE=1 -G DETECT_ONLY=1 acf_ram_1r1w.v acf_compact.v acf_ingress.v acf_syndrome.v acf_ribm.v acf_solver.v acf_chien.v acf_forney.v acf_corrector.v acf_rx.v acf_formal_rx.sv --top acf_formal_rx
prep -top acf_formal_rx
setundef -init -zero
opt_dff -sat
opt_clean

[files]
../../rtl/include/acf_defs.vh
../../rtl/include/acf_gf.vh
../../rtl/mem/acf_ram_1r1w.v
../../rtl/acf_compact.v
../../rtl/acf_ingress.v
../../rtl/acf_syndrome.v
../../rtl/acf_ribm.v
../../rtl/acf_solver.v
../../rtl/acf_chien.v
../../rtl/acf_forney.v
../../rtl/acf_corrector.v
../../rtl/acf_rx.v
acf_formal_rx.sv
