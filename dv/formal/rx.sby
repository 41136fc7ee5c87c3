[tasks]
order_window order bmc
order_free order bmc
data_window data bmc
data_algebra data bmc

[options]
bmc: mode bmc
order_window: depth 52
order_free: depth 13
data_window: depth 51
data_algebra: depth 51

[engines]
bmc: abc bmc3

[script]
order_window: read_slang -G CHECK_DATA=0 -G INPUT_CYCLES=4 --top acf_formal_rx acf_ram_1r1w.v acf_compact.v acf_ingress.v acf_syndrome.v acf_ribm.v acf_solver.v acf_chien.v acf_forney.v acf_corrector.v acf_rx.v acf_formal_rx.sv
order_free: read_slang -G CHECK_DATA=0 -G INPUT_CYCLES=0 --top acf_formal_rx acf_ram_1r1w.v acf_compact.v acf_ingress.v acf_syndrome.v acf_ribm.v acf_solver.v acf_chien.v acf_forney.v acf_corrector.v acf_rx.v acf_formal_rx.sv
data_window: read_slang -G CHECK_DATA=1 -G INPUT_CYCLES=3 --top acf_formal_rx acf_ram_1r1w.v acf_compact.v acf_ingress.v acf_syndrome.v acf_ribm.v acf_solver.v acf_chien.v acf_forney.v acf_corrector.v acf_rx.v acf_formal_rx.sv
data_algebra: read_slang -G CHECK_DATA=2 -G INPUT_CYCLES=3 --top acf_formal_rx acf_ram_1r1w.v acf_compact.v acf_ingress.v acf_syndrome.v acf_ribm.v acf_solver.v acf_chien.v acf_forney.v acf_corrector.v acf_rx.v acf_formal_rx.sv
prep -top acf_formal_rx
# Ordering and timing do not read the verdicts or error rows, and the data
# properties but the algebra hold for any locator
order: cutpoint w:u_rx.chn_vrd_* w:u_rx.fny_err_*
data_window: cutpoint w:u_rx.slv_lb_rd_*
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
