// Build sizes of the link testbench

`ifndef ACF_LINK_TB_DEFS_SVH
`define ACF_LINK_TB_DEFS_SVH

`ifdef LINK_FORMAL_SIZE
`define LINK_LINE_W 32
`define LINK_FLIT_BEATS 2
`define LINK_SEQ_W 4
`define LINK_TX_FLITS 4
`define LINK_RX_FLITS 4
`define LINK_CRC_W 8
`define LINK_CRC_POLY 64'h07
`else
`define LINK_LINE_W 320
`define LINK_FLIT_BEATS 8
`define LINK_SEQ_W 10
`define LINK_TX_FLITS 128
`define LINK_RX_FLITS 64
`define LINK_CRC_W 64
`define LINK_CRC_POLY 64'h42F0_E1EB_A9EA_3693
`endif

`endif
