// Build sizes of the lane testbench

`ifndef ACF_LANE_TB_DEFS_SVH
`define ACF_LANE_TB_DEFS_SVH

`ifdef LANE_SMALL
`define LANE_AM_PERIOD 64
`else
`define LANE_AM_PERIOD 2048
`endif

`endif
