-F ../../../rtl/acf.f
../../../rtl/link/acf_link_crc.v
../../../rtl/link/acf_link_tx_buf.v
../../../rtl/link/acf_link_tx_sched.v
../../../rtl/link/acf_link_rx_check.v
../../../rtl/link/acf_link_rx_order.v
../../../rtl/link/acf_link_regs.v
../../../rtl/link/acf_link.v
../../models/fakeregfile_128x64.v
acf_link_fec_channel.sv
acf_link_fec_adapter.sv
tb_link_loopback.sv
