module acf_regs #(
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
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    ing_code_take,
    ing_code_active,
    reg_tx_pend_valid,
    reg_tx_pend_code,
    enc_code_take,
    enc_code_active,
    cor_sts_valid,
    cor_sts_uncorr,
    cor_sts_detect,
    cor_sts_cut,
    cor_sts_symbols,
    cor_sts_bits,
    ing_stray_s1
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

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

  // Receive code
  output wire reg_rx_pend_valid;
  output wire [CODE_W-1:0] reg_rx_pend_code;
  input wire ing_code_take;
  input wire [CODE_W-1:0] ing_code_active;

  // Transmit code
  output wire reg_tx_pend_valid;
  output wire [CODE_W-1:0] reg_tx_pend_code;
  input wire enc_code_take;
  input wire [CODE_W-1:0] enc_code_active;

  // Statistics
  input wire cor_sts_valid;
  input wire cor_sts_uncorr;
  input wire cor_sts_detect;
  input wire cor_sts_cut;
  input wire [L_W-1:0] cor_sts_symbols;
  input wire [BITCNT_W-1:0] cor_sts_bits;
  input wire ing_stray_s1;

endmodule
