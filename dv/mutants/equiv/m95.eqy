# Lane remap, the pad above the physical lanes in the good-marker flags,
# which count only where the aligned flag, zero in the pad, is set too
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/acf_lane_remap.v --top acf_lane_remap

[gate]
read_slang -I rtl/include rtl/lane/acf_lane_remap.v --top acf_lane_remap

[script]
prep -top acf_lane_remap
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
