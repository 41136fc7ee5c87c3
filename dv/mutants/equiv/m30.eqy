# RAM spare columns, at the two sizes of the default build that have them
# (solver queue 619 by 16 and lambda buffer 616 by 64, ten macros each)
[gold]
read_slang gold/rtl/mem/acf_ram_1r1w.v gold/dv/models/fakeregfile_128x64.v gold/dv/mutants/equiv/acf_ram_spare.sv --top acf_ram_spare

[gate]
read_slang rtl/mem/acf_ram_1r1w.v dv/models/fakeregfile_128x64.v dv/mutants/equiv/acf_ram_spare.sv --top acf_ram_spare

[script]
proc
opt -full
rename -hide w:* x:* %d
opt_clean -purge
memory_map
opt -full
# The spare bits of the macro model are never read. Splitting every cell by
# the use of its output bits, once per logic level between the RAM output and
# the write data, drops them with the ones the fault writes.
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
splitcells
opt_clean -purge
# Bits of a memory word that lost their flops are cut off the word, so that
# only register outputs and ports are matched
splitnets -driver
select -set keep t:*dff* %co:+[Q] w:* %i
autoname @keep
rename -hide w:* @keep %d x:* %d
opt_clean -purge

# Partitions that SAT does not settle in time go to ABC
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
