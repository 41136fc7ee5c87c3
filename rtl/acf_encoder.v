module acf_encoder #(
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
    tx_in_valid,
    tx_in_soc,
    tx_in_data,
    reg_tx_pend_valid,
    reg_tx_pend_code,
    enc_code_take,
    enc_code_active,
    enc_out_valid,
    enc_out_soc,
    enc_out_data,
    enc_out_cut
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] ing_ts_now;

  // Transmit input
  input wire tx_in_valid;
  input wire tx_in_soc;
  input wire [DATA_W-1:0] tx_in_data;

  // Code registers
  input wire reg_tx_pend_valid;
  input wire [CODE_W-1:0] reg_tx_pend_code;
  output wire enc_code_take;
  output wire [CODE_W-1:0] enc_code_active;

  // Transmit output
  output wire enc_out_valid;
  output wire enc_out_soc;
  output wire [DATA_W-1:0] enc_out_data;
  output wire enc_out_cut;

endmodule
