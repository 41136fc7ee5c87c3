# Receive order slot decode, width of the zero padding
[gold]
read_slang -I gold/rtl/include gold/rtl/mem/acf_ram_1r1w.v gold/dv/models/fakeregfile_128x64.v gold/rtl/link/acf_link_rx_order.v --top acf_link_rx_order --blackboxed-module fakeregfile_128x64

[gate]
read_slang -I rtl/include rtl/mem/acf_ram_1r1w.v dv/models/fakeregfile_128x64.v rtl/link/acf_link_rx_order.v --top acf_link_rx_order --blackboxed-module fakeregfile_128x64

[script]
prep -top acf_link_rx_order
memory_map
opt_clean
# Match on ports, register outputs and macro pins only. Every other net gets
# a private name, because a matched net in the mutated cone would fail on its
# own.
select -set keep t:*dff* %co:+[Q] t:fakeregfile_128x64 %x %u w:* %i
rename -hide w:* @keep %d x:* %d

# Partitions that SAT does not settle in time go to ABC
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
