# Lane registers, the default of the read value, whose bit 0 every
# register that uses it sets
[gold]
read_slang -I gold/rtl/include gold/rtl/lib/acf_sync_bit.v gold/rtl/lane/acf_lane_regs.v --top acf_lane_regs

[gate]
read_slang -I rtl/include rtl/lib/acf_sync_bit.v rtl/lane/acf_lane_regs.v --top acf_lane_regs

[script]
prep -top acf_lane_regs
memory_map
opt_clean
# Match on ports and register outputs only. Every other net gets a private
# name, because a matched net in the mutated cone would fail on its own.
select -set keep t:*dff* %co:+[Q] w:* %i
rename -hide w:* @keep %d x:* %d

# Partitions that SAT does not settle in time go to ABC
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
