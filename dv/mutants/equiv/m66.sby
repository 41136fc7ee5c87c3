# m66, reset value of the deskew's marker time T
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
# Original
read_slang -I gold/include gold/lane/acf_lane_deskew.v --top acf_lane_deskew
hierarchy -top acf_lane_deskew
proc
flatten
opt_clean
expose -dff w:dsk_*_q
rename acf_lane_deskew gold_deskew
design -stash gold

# Mutated
read_slang -I gate/include gate/lane/acf_lane_deskew.v --top acf_lane_deskew
hierarchy -top acf_lane_deskew
proc
flatten
opt_clean
expose -dff w:dsk_*_q
rename acf_lane_deskew gate_deskew
design -stash gate

# Both sides with their registers as ports, which the harness also asserts
# equal, so that induction needs no long unrolling
design -copy-from gold -as gold_deskew gold_deskew
design -copy-from gate -as gate_deskew gate_deskew
read_verilog -sv -formal -Igold/include harness.sv
prep -top m66_harness

[files]
gold gold/rtl
gate rtl
harness.sv gold/dv/mutants/equiv/m66_harness.sv
