# m90, reset value of the held configuration record
[options]
mode prove
depth 3
multiclock on

[engines]
smtbmc bitwuzla

[script]
# Original
read_slang -I gold/include gold/lib/acf_sync_bit.v gold/lane/acf_lane_rx_reset.v gold/lane/acf_lane_regs.v gold/lane/acf_lane_rx_stat.v harness.sv --top m90_assembly
hierarchy -top m90_assembly
flatten
rename m90_assembly gold_m90_assembly
design -stash gold

# Mutated
read_slang -I gate/include gate/lib/acf_sync_bit.v gate/lane/acf_lane_rx_reset.v gate/lane/acf_lane_regs.v gate/lane/acf_lane_rx_stat.v harness.sv --top m90_assembly
hierarchy -top m90_assembly
flatten
rename m90_assembly gate_m90_assembly
design -stash gate

# Both sides on shared inputs
design -copy-from gold -as gold_m90_assembly gold_m90_assembly
design -copy-from gate -as gate_m90_assembly gate_m90_assembly
read_verilog -sv -formal harness.sv
hierarchy -top m90_harness
prep -top m90_harness
flatten
opt_merge -share_all
opt_clean

[files]
gold gold/rtl
gate rtl
harness.sv gold/dv/mutants/equiv/m90_harness.sv
