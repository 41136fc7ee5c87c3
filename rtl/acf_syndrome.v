module acf_syndrome #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1
) (
    clk,
    rst_n,
    in_beat_valid,
    in_beat_first,
    in_beat_data,
    in_wend_valid,
    in_wend_desc,
    in_wend_eras,
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_eras,
    syn_rec_syn,
    syn_rec_zero
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Beats and word-end records
  input wire in_beat_valid;
  input wire in_beat_first;
  input wire [DATA_W-1:0] in_beat_data;
  input wire in_wend_valid;
  input wire [WD_W-1:0] in_wend_desc;
  input wire [NSYN*SYM_W-1:0] in_wend_eras;

  // Word record with syndromes
  output wire syn_rec_valid;
  output wire [WD_W-1:0] syn_rec_desc;
  output wire [NSYN*SYM_W-1:0] syn_rec_eras;
  output wire [NSYN*SYM_W-1:0] syn_rec_syn;
  output wire syn_rec_zero;

endmodule
