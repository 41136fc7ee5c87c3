# Forney queue push, default fill of the rotation network. The fill lands in
# queue entries that only a push of more than LANES roots selects, so the unit
# is proved inside a wrapper that keeps the count legal.
[gold]
read_slang -I gold/rtl/include gold/rtl/acf_forney.v gold/dv/mutants/equiv/acf_forney_contract.sv --top acf_forney_contract

[gate]
read_slang -I rtl/include rtl/acf_forney.v dv/mutants/equiv/acf_forney_contract.sv --top acf_forney_contract

[script]
prep -top acf_forney_contract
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
