[tasks]
order
reach
progress
wait

[options]
order: mode bmc
order: depth 46
reach: mode cover
reach: depth 46
progress: mode bmc
progress: depth 52
wait: mode cover
wait: depth 52

[engines]
order: abc bmc3
progress: abc bmc3
reach: smtbmc yices
wait: smtbmc yices

[script]
order: read_slang --top acf_link_formal_pair acf_ram_1r1w.v acf_link_crc.v acf_link_tx_buf.v acf_link_tx_sched.v acf_link_rx_check.v acf_link_rx_order.v acf_link_regs.v acf_link.v acf_link_formal_pair.sv
reach: read_slang --top acf_link_formal_pair acf_ram_1r1w.v acf_link_crc.v acf_link_tx_buf.v acf_link_tx_sched.v acf_link_rx_check.v acf_link_rx_order.v acf_link_regs.v acf_link.v acf_link_formal_pair.sv
progress: read_slang --top acf_link_formal_pair -G PROGRESS=1 -G PROGRESS_BOUND=32 -G PROGRESS_COVER=28 -G CLEAN_BY=24 acf_ram_1r1w.v acf_link_crc.v acf_link_tx_buf.v acf_link_tx_sched.v acf_link_rx_check.v acf_link_rx_order.v acf_link_regs.v acf_link.v acf_link_formal_pair.sv
wait: read_slang --top acf_link_formal_pair -G PROGRESS=1 -G PROGRESS_BOUND=32 -G PROGRESS_COVER=28 -G CLEAN_BY=24 acf_ram_1r1w.v acf_link_crc.v acf_link_tx_buf.v acf_link_tx_sched.v acf_link_rx_check.v acf_link_rx_order.v acf_link_regs.v acf_link.v acf_link_formal_pair.sv
prep -top acf_link_formal_pair
flatten
memory_map
# The CRC state of both ends is cut. The harness decides each verdict from
# the faults the line put into the flit, which the crc run justifies.
cutpoint w:u_a.u_rx_check.rxc_crc_s2 w:u_b.u_rx_check.rxc_crc_s2
cutpoint w:u_a.u_tx_sched.sch_crc_q w:u_b.u_tx_sched.sch_crc_q
cutpoint w:u_a.u_tx_sched.sch_crc_last w:u_b.u_tx_sched.sch_crc_last
opt_clean

[files]
../../../rtl/include/acf_link_defs.vh
../../../rtl/mem/acf_ram_1r1w.v
../../../rtl/link/acf_link_crc.v
../../../rtl/link/acf_link_tx_buf.v
../../../rtl/link/acf_link_tx_sched.v
../../../rtl/link/acf_link_rx_check.v
../../../rtl/link/acf_link_rx_order.v
../../../rtl/link/acf_link_regs.v
../../../rtl/link/acf_link.v
acf_link_formal_pair.sv
