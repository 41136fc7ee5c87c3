# Scheduler queue count, width of the zero extension
[gold]
read_slang -I gold/rtl/include gold/rtl/link/acf_link_crc.v gold/rtl/link/acf_link_tx_sched.v --top acf_link_tx_sched

[gate]
read_slang -I rtl/include rtl/link/acf_link_crc.v rtl/link/acf_link_tx_sched.v --top acf_link_tx_sched

[script]
prep -top acf_link_tx_sched
memory_map
opt_clean
# Match on ports, register outputs and macro pins only. Every other net gets
# a private name, because a matched net in the mutated cone would fail on its
# own.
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
