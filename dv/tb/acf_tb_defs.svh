// Build selection for the top-level testbench
`ifndef ACF_TB_DEFS_SVH
`define ACF_TB_DEFS_SVH

`ifdef ACF_MIN
`define ACF_ERASURE_EN 0
`define ACF_ENCODER_EN 0
`define ACF_DETECT_EN 0
`define ACF_HISTOGRAM_EN 0
`endif

`ifndef ACF_SYM_W
`define ACF_SYM_W 10
`endif
`ifndef ACF_LANES
`define ACF_LANES 32
`endif
`ifndef ACF_T_MAX
`define ACF_T_MAX 15
`endif
`ifndef ACF_N_MAX
`define ACF_N_MAX 544
`endif
`ifndef ACF_FIELD_POLY
`define ACF_FIELD_POLY 'h409
`endif
`ifndef ACF_FCR
`define ACF_FCR 0
`endif
`ifndef ACF_ERASURE_EN
`define ACF_ERASURE_EN 1
`endif
`ifndef ACF_ENCODER_EN
`define ACF_ENCODER_EN 1
`endif
`ifndef ACF_DETECT_EN
`define ACF_DETECT_EN 1
`endif
`ifndef ACF_HISTOGRAM_EN
`define ACF_HISTOGRAM_EN 1
`endif

`define ACF_DATA_W (`ACF_SYM_W * `ACF_LANES)
`define ACF_STS_SYM_W $clog2(2 * `ACF_T_MAX + 1)
`define ACF_STS_BITS_W $clog2(2 * `ACF_T_MAX * `ACF_SYM_W + 1)
`define ACF_STS_ERA_W $clog2(2 * `ACF_T_MAX + 2)

// LATENCY is given for the default build. The other shipped builds keep
// B_MAX and T_MAX, so we hold them to the same figure unless told otherwise.
`ifndef ACF_LATENCY
`define ACF_LATENCY 95
`endif

`endif
