// Receive path: ingress, syndrome, solver, Chien, Forney and corrector.
// Every word is scheduled from its virtual start V, so the back end runs at
// fixed offsets from V whatever the code, and the solve is the one elastic
// step. The code registers stay outside, in the register block.
module acf_rx #(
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
    rx_in_valid,
    rx_in_soc,
    rx_in_data,
    rx_in_erase,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    ing_code_take,
    ing_code_active,
    ing_ts_now,
    ing_stray_s1,
    rx_out_valid,
    rx_out_soc,
    rx_out_data,
    rx_out_poison,
    rx_sts_valid,
    rx_sts_uncorr,
    rx_sts_detect,
    rx_sts_cut,
    rx_sts_symbols,
    rx_sts_bits,
    rx_sts_erasures
);

  `include "acf_defs.vh"

  input wire clk;
  input wire rst_n;

  // Receive in
  input wire rx_in_valid;
  input wire rx_in_soc;
  input wire [DATA_W-1:0] rx_in_data;
  input wire [LANES-1:0] rx_in_erase;

  // Code registers
  input wire reg_rx_pend_valid;
  input wire [CODE_W-1:0] reg_rx_pend_code;
  output wire ing_code_take;
  output wire [CODE_W-1:0] ing_code_active;

  // Cycle count and stray beats
  output wire [TS_W-1:0] ing_ts_now;
  output wire ing_stray_s1;

  // Receive out
  output wire rx_out_valid;
  output wire rx_out_soc;
  output wire [DATA_W-1:0] rx_out_data;
  output wire rx_out_poison;

  // Word status
  output wire rx_sts_valid;
  output wire rx_sts_uncorr;
  output wire rx_sts_detect;
  output wire rx_sts_cut;
  output wire [L_W-1:0] rx_sts_symbols;
  output wire [BITCNT_W-1:0] rx_sts_bits;
  output wire [F_W-1:0] rx_sts_erasures;

  // Ingress
  wire ing_row_wr_s1;
  wire [ROW_W-1:0] ing_row_addr_s1;
  wire [DATA_W-1:0] ing_row_data_s1;
  wire ing_row_first_s1;
  wire ing_row_detect_s1;
  wire [TS_W-1:0] ing_row_ts_s1;
  wire ing_beat_valid_s2;
  wire ing_beat_first_s2;
  wire [DATA_W-1:0] ing_beat_data_s2;
  wire ing_wend_valid_s2;
  wire [WD_W-1:0] ing_wend_desc_s2;
  wire [NSYN*SYM_W-1:0] ing_wend_eras_s2;

  // Word end and syndrome record
  wire syn_end_valid;
  wire [WD_W-1:0] syn_end_desc;
  wire syn_end_zero;
  wire syn_rec_valid;
  wire [WD_W-1:0] syn_rec_desc;
  wire [NSYN*SYM_W-1:0] syn_rec_eras;
  wire [NSYN*SYM_W-1:0] syn_rec_syn;

  // Locator buffer read
  wire chn_lb_rd_en;
  wire [SLOT_W-1:0] chn_lb_rd_slot;
  wire [LB_W-1:0] slv_lb_rd_data;
  wire slv_lb_rd_written;

  // Forney queue push and verdict
  wire chn_fq_push;
  wire [ROW_W-1:0] chn_fq_row;
  wire [T_W-1:0] chn_fq_t;
  wire [LCNT_W-1:0] chn_fq_count;
  wire [LANES*FE_W-1:0] chn_fq_entries;
  wire chn_vrd_valid;
  wire [SEQ_W-1:0] chn_vrd_seq;
  wire chn_vrd_ok;

  // Error rows
  wire fny_err_wr;
  wire [ROW_W-1:0] fny_err_row;
  wire [DATA_W-1:0] fny_err_data;

  acf_ingress #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(rx_in_data),
      .rx_in_erase(rx_in_erase),
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(ing_code_take),
      .ing_code_active(ing_code_active),
      .ing_ts_now(ing_ts_now),
      .ing_row_wr_s1(ing_row_wr_s1),
      .ing_row_addr_s1(ing_row_addr_s1),
      .ing_row_data_s1(ing_row_data_s1),
      .ing_row_first_s1(ing_row_first_s1),
      .ing_row_detect_s1(ing_row_detect_s1),
      .ing_row_ts_s1(ing_row_ts_s1),
      .ing_stray_s1(ing_stray_s1),
      .ing_beat_valid_s2(ing_beat_valid_s2),
      .ing_beat_first_s2(ing_beat_first_s2),
      .ing_beat_data_s2(ing_beat_data_s2),
      .ing_wend_valid_s2(ing_wend_valid_s2),
      .ing_wend_desc_s2(ing_wend_desc_s2),
      .ing_wend_eras_s2(ing_wend_eras_s2)
  );

  acf_syndrome #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_syndrome (
      .clk(clk),
      .rst_n(rst_n),
      .in_beat_valid(ing_beat_valid_s2),
      .in_beat_first(ing_beat_first_s2),
      .in_beat_data(ing_beat_data_s2),
      .in_wend_valid(ing_wend_valid_s2),
      .in_wend_desc(ing_wend_desc_s2),
      .in_wend_eras(ing_wend_eras_s2),
      .syn_end_valid(syn_end_valid),
      .syn_end_desc(syn_end_desc),
      .syn_end_zero(syn_end_zero),
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .syn_rec_eras(syn_rec_eras),
      .syn_rec_syn(syn_rec_syn)
  );

  acf_solver #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_solver (
      .clk(clk),
      .rst_n(rst_n),
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .syn_rec_eras(syn_rec_eras),
      .syn_rec_syn(syn_rec_syn),
      .chn_lb_rd_en(chn_lb_rd_en),
      .chn_lb_rd_slot(chn_lb_rd_slot),
      .slv_lb_rd_data(slv_lb_rd_data),
      .slv_lb_rd_written(slv_lb_rd_written)
  );

  acf_chien #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_chien (
      .clk(clk),
      .rst_n(rst_n),
      .ing_ts_now(ing_ts_now),
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .chn_lb_rd_en(chn_lb_rd_en),
      .chn_lb_rd_slot(chn_lb_rd_slot),
      .slv_lb_rd_data(slv_lb_rd_data),
      .slv_lb_rd_written(slv_lb_rd_written),
      .chn_fq_push(chn_fq_push),
      .chn_fq_row(chn_fq_row),
      .chn_fq_t(chn_fq_t),
      .chn_fq_count(chn_fq_count),
      .chn_fq_entries(chn_fq_entries),
      .chn_vrd_valid(chn_vrd_valid),
      .chn_vrd_seq(chn_vrd_seq),
      .chn_vrd_ok(chn_vrd_ok)
  );

  acf_forney #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_forney (
      .clk(clk),
      .rst_n(rst_n),
      .chn_fq_push(chn_fq_push),
      .chn_fq_row(chn_fq_row),
      .chn_fq_t(chn_fq_t),
      .chn_fq_count(chn_fq_count),
      .chn_fq_entries(chn_fq_entries),
      .fny_err_wr(fny_err_wr),
      .fny_err_row(fny_err_row),
      .fny_err_data(fny_err_data)
  );

  acf_corrector #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_corrector (
      .clk(clk),
      .rst_n(rst_n),
      .ing_ts_now(ing_ts_now),
      .ing_row_wr_s1(ing_row_wr_s1),
      .ing_row_addr_s1(ing_row_addr_s1),
      .ing_row_data_s1(ing_row_data_s1),
      .ing_row_first_s1(ing_row_first_s1),
      .ing_row_detect_s1(ing_row_detect_s1),
      .ing_row_ts_s1(ing_row_ts_s1),
      .syn_end_valid(syn_end_valid),
      .syn_end_desc(syn_end_desc),
      .syn_end_zero(syn_end_zero),
      .chn_vrd_valid(chn_vrd_valid),
      .chn_vrd_seq(chn_vrd_seq),
      .chn_vrd_ok(chn_vrd_ok),
      .fny_err_wr(fny_err_wr),
      .fny_err_row(fny_err_row),
      .fny_err_data(fny_err_data),
      .cor_out_valid(rx_out_valid),
      .cor_out_soc(rx_out_soc),
      .cor_out_data(rx_out_data),
      .cor_out_poison(rx_out_poison),
      .cor_sts_valid(rx_sts_valid),
      .cor_sts_uncorr(rx_sts_uncorr),
      .cor_sts_detect(rx_sts_detect),
      .cor_sts_cut(rx_sts_cut),
      .cor_sts_symbols(rx_sts_symbols),
      .cor_sts_bits(rx_sts_bits),
      .cor_sts_erasures(rx_sts_erasures)
  );

endmodule
