module acf_forney #(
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
    chn_fq_push,
    chn_fq_row,
    chn_fq_t,
    chn_fq_count,
    chn_fq_entries,
    fny_err_wr,
    fny_err_row,
    fny_err_data
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Forney queue push
  input wire chn_fq_push;
  input wire [ROW_W-1:0] chn_fq_row;
  input wire [T_W-1:0] chn_fq_t;
  input wire [LCNT_W-1:0] chn_fq_count;
  input wire [LANES*FE_W-1:0] chn_fq_entries;

  // Error rows
  output wire fny_err_wr;
  output wire [ROW_W-1:0] fny_err_row;
  output wire [DATA_W-1:0] fny_err_data;

endmodule
