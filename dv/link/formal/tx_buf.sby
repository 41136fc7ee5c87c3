[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top acf_link_formal_tx_buf acf_ram_1r1w.v acf_link_tx_buf.v acf_link_formal_tx_buf.sv
prep -top acf_link_formal_tx_buf

[files]
../../../rtl/include/acf_link_defs.vh
../../../rtl/mem/acf_ram_1r1w.v
../../../rtl/link/acf_link_tx_buf.v
acf_link_formal_tx_buf.sv
