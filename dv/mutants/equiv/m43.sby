# Token type reset value of the scheduler, proved from reset
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# Original
read_slang -I gold/include gold/link/acf_link_crc.v gold/link/acf_link_tx_sched.v --top acf_link_tx_sched
hierarchy -top acf_link_tx_sched
flatten
memory_map
# Every register becomes a port. All but the token types and the line
# register are cut as well, so that the harness decides which copy the logic
# reads. The CRC units are cut at their outputs for the same reason.
expose -dff w:sch_tok_type_* w:sch_out_data_q w:sch_out_tag_q
expose -dff -cut w:sch_* w:sch_tok_type_* %d w:sch_out_data_q %d w:sch_out_tag_q %d
expose w:sch_crc_start w:sch_beat_s2
expose -cut w:sch_crc_beat w:sch_crc_last
rename acf_link_tx_sched gold_sched
design -stash gold

# Mutant
read_slang -I gate/include gate/link/acf_link_crc.v gate/link/acf_link_tx_sched.v --top acf_link_tx_sched
hierarchy -top acf_link_tx_sched
flatten
memory_map
expose -dff w:sch_tok_type_* w:sch_out_data_q w:sch_out_tag_q
expose -dff -cut w:sch_* w:sch_tok_type_* %d w:sch_out_data_q %d w:sch_out_tag_q %d
expose w:sch_crc_start w:sch_beat_s2
expose -cut w:sch_crc_beat w:sch_crc_last
rename acf_link_tx_sched gate_sched
design -stash gate

# Harness
design -copy-from gold -as gold_sched gold_sched
design -copy-from gate -as gate_sched gate_sched
read_verilog -sv -formal harness.sv
prep -top acf_m43_harness
flatten
opt_clean

[files]
gold gold/rtl
gate rtl
harness.sv gold/dv/mutants/equiv/m43_harness.sv
