[tasks]
prove

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang --top acf_link_formal_crc acf_link_crc.v acf_link_formal_crc.sv
prep -top acf_link_formal_crc

[files]
../../../rtl/include/acf_link_defs.vh
../../../rtl/link/acf_link_crc.v
acf_link_formal_crc.sv
