module acf_corrector #(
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
    ing_ts_now,
    ing_row_wr_s1,
    ing_row_addr_s1,
    ing_row_data_s1,
    ing_row_first_s1,
    ing_row_detect_s1,
    ing_row_ts_s1,
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_zero,
    chn_vrd_valid,
    chn_vrd_seq,
    chn_vrd_ok,
    fny_err_wr,
    fny_err_row,
    fny_err_data,
    cor_out_valid,
    cor_out_soc,
    cor_out_data,
    cor_out_poison,
    cor_sts_valid,
    cor_sts_uncorr,
    cor_sts_detect,
    cor_sts_cut,
    cor_sts_symbols,
    cor_sts_bits,
    cor_sts_erasures
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] ing_ts_now;

  // Delay-buffer write and row tags
  input wire ing_row_wr_s1;
  input wire [ROW_W-1:0] ing_row_addr_s1;
  input wire [DATA_W-1:0] ing_row_data_s1;
  input wire ing_row_first_s1;
  input wire ing_row_detect_s1;
  input wire [TS_W-1:0] ing_row_ts_s1;

  // Word records
  input wire syn_rec_valid;
  input wire [WD_W-1:0] syn_rec_desc;
  input wire syn_rec_zero;

  // Verdicts and error rows
  input wire chn_vrd_valid;
  input wire [SEQ_W-1:0] chn_vrd_seq;
  input wire chn_vrd_ok;
  input wire fny_err_wr;
  input wire [ROW_W-1:0] fny_err_row;
  input wire [DATA_W-1:0] fny_err_data;

  // Output beats
  output wire cor_out_valid;
  output wire cor_out_soc;
  output wire [DATA_W-1:0] cor_out_data;
  output wire cor_out_poison;

  // Word status
  output wire cor_sts_valid;
  output wire cor_sts_uncorr;
  output wire cor_sts_detect;
  output wire cor_sts_cut;
  output wire [L_W-1:0] cor_sts_symbols;
  output wire [BITCNT_W-1:0] cor_sts_bits;
  output wire [F_W-1:0] cor_sts_erasures;

endmodule
