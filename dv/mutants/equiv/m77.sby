# Lane remap and receive FIFO, reset value of the decoded start flag
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
# Original remap, with its control registers as outputs
read_slang -I gold/include gold/lane/acf_lane_remap.v --top acf_lane_remap
prep -top acf_lane_remap
expose w:rmp_wr_q w:rmp_open_q w:rmp_stop_q w:rmp_good_since_q w:rmp_left_q
rename acf_lane_remap gold_acf_lane_remap
design -stash gold_remap

# Original FIFO, with its pointers and the start flag column of the storage
read_slang -I gold/include gold/lib/acf_sync_bit.v gold/mem/acf_ram_2clk.v gold_models/fakeregfile_128x64.v gold/lane/acf_lane_cdc_fifo.v --top acf_lane_cdc_fifo
prep -top acf_lane_cdc_fifo
flatten
memory_map
opt -keepdc
expose w:fifo_wr_bin_q w:fifo_no_room_q w:fifo_rd_bin_q w:fifo_rd_gray_q
expose w:u_ram.g_macro.g_col?5?.u_macro.mem* w:u_ram.g_macro.g_col?5?.u_macro.rdata_out
rename acf_lane_cdc_fifo gold_acf_lane_cdc_fifo
design -stash gold_fifo

# Mutant remap and FIFO, the same registers cut
read_slang -I gate/include gate/lane/acf_lane_remap.v --top acf_lane_remap
prep -top acf_lane_remap
expose -cut w:rmp_wr_q w:rmp_open_q w:rmp_stop_q w:rmp_good_since_q w:rmp_left_q
rename acf_lane_remap gate_acf_lane_remap
design -stash gate_remap

read_slang -I gate/include gate/lib/acf_sync_bit.v gate/mem/acf_ram_2clk.v gate_models/fakeregfile_128x64.v gate/lane/acf_lane_cdc_fifo.v --top acf_lane_cdc_fifo
prep -top acf_lane_cdc_fifo
flatten
memory_map
opt -keepdc
expose -cut w:fifo_wr_bin_q w:fifo_no_room_q w:fifo_rd_bin_q w:fifo_rd_gray_q
expose w:u_ram.g_macro.g_col?5?.u_macro.mem* w:u_ram.g_macro.g_col?5?.u_macro.rdata_out
rename acf_lane_cdc_fifo gate_acf_lane_cdc_fifo
design -stash gate_fifo

# Harness
design -copy-from gold_remap -as gold_acf_lane_remap gold_acf_lane_remap
design -copy-from gold_fifo -as gold_acf_lane_cdc_fifo gold_acf_lane_cdc_fifo
design -copy-from gate_remap -as gate_acf_lane_remap gate_acf_lane_remap
design -copy-from gate_fifo -as gate_acf_lane_cdc_fifo gate_acf_lane_cdc_fifo
read_verilog -sv -formal -Igold/include harness.sv
prep -top m77_harness
flatten

# Identical cells of the two sides merge, flops included, and merged flops
# share their power-up value. The other passes keep don't-care values, so
# that no other initial value is fixed. The second merge is bit by bit, for
# the registers and storage rows that differ in the start flag alone.
opt_merge -share_all
opt -keepdc
techmap
opt -keepdc -fast
opt_merge -share_all
opt -keepdc

# Undefined bits, such as those of a part select past the end of a vector,
# become free inputs
setundef -anyseq
opt_clean

[files]
gold gold/rtl
gate rtl
gold_models gold/dv/models
gate_models dv/models
harness.sv gold/dv/mutants/equiv/m77_harness.sv
