+incdir+include
mem/acf_ram_1r1w.v
link/acf_link_crc.v
link/acf_link_tx_buf.v
link/acf_link_tx_sched.v
link/acf_link_rx_check.v
link/acf_link_rx_order.v
link/acf_link_regs.v
link/acf_link.v
