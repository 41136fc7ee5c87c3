// Accordion-FEC top level: receive path, transmit encoder and APB4 registers
module acf_top #(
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
    rx_sts_erasures,
    tx_in_valid,
    tx_in_soc,
    tx_in_data,
    tx_out_valid,
    tx_out_soc,
    tx_out_data,
    tx_out_cut,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  `include "acf_defs.vh"

  input wire clk;
  input wire rst_n;

  // Receive in
  input wire rx_in_valid;
  input wire rx_in_soc;
  input wire [DATA_W-1:0] rx_in_data;
  input wire [LANES-1:0] rx_in_erase;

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

  // Transmit
  input wire tx_in_valid;
  input wire tx_in_soc;
  input wire [DATA_W-1:0] tx_in_data;
  output wire tx_out_valid;
  output wire tx_out_soc;
  output wire [DATA_W-1:0] tx_out_data;
  output wire tx_out_cut;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // Code registers
  wire reg_rx_pend_valid;
  wire [CODE_W-1:0] reg_rx_pend_code;
  wire ing_code_take;
  wire [CODE_W-1:0] ing_code_active;
  wire reg_tx_pend_valid;
  wire [CODE_W-1:0] reg_tx_pend_code;
  wire enc_code_take;
  wire [CODE_W-1:0] enc_code_active;

  // Receive path
  wire [TS_W-1:0] ing_ts_now;
  wire ing_stray_s1;

  acf_rx #(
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
  ) u_rx (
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
      .ing_stray_s1(ing_stray_s1),
      .rx_out_valid(rx_out_valid),
      .rx_out_soc(rx_out_soc),
      .rx_out_data(rx_out_data),
      .rx_out_poison(rx_out_poison),
      .rx_sts_valid(rx_sts_valid),
      .rx_sts_uncorr(rx_sts_uncorr),
      .rx_sts_detect(rx_sts_detect),
      .rx_sts_cut(rx_sts_cut),
      .rx_sts_symbols(rx_sts_symbols),
      .rx_sts_bits(rx_sts_bits),
      .rx_sts_erasures(rx_sts_erasures)
  );

  acf_encoder #(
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
  ) u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .ing_ts_now(ing_ts_now),
      .tx_in_valid(tx_in_valid),
      .tx_in_soc(tx_in_soc),
      .tx_in_data(tx_in_data),
      .reg_tx_pend_valid(reg_tx_pend_valid),
      .reg_tx_pend_code(reg_tx_pend_code),
      .enc_code_take(enc_code_take),
      .enc_code_active(enc_code_active),
      .enc_out_valid(tx_out_valid),
      .enc_out_soc(tx_out_soc),
      .enc_out_data(tx_out_data),
      .enc_out_cut(tx_out_cut)
  );

  acf_regs #(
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
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(ing_code_take),
      .ing_code_active(ing_code_active),
      .reg_tx_pend_valid(reg_tx_pend_valid),
      .reg_tx_pend_code(reg_tx_pend_code),
      .enc_code_take(enc_code_take),
      .enc_code_active(enc_code_active),
      .cor_sts_valid(rx_sts_valid),
      .cor_sts_uncorr(rx_sts_uncorr),
      .cor_sts_detect(rx_sts_detect),
      .cor_sts_cut(rx_sts_cut),
      .cor_sts_symbols(rx_sts_symbols),
      .cor_sts_bits(rx_sts_bits),
      .ing_stray_s1(ing_stray_s1)
  );

endmodule
