module acf_ingress #(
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
    ing_row_wr_s1,
    ing_row_addr_s1,
    ing_row_data_s1,
    ing_row_first_s1,
    ing_row_detect_s1,
    ing_row_ts_s1,
    ing_stray_s1,
    ing_beat_valid_s2,
    ing_beat_first_s2,
    ing_beat_data_s2,
    ing_wend_valid_s2,
    ing_wend_desc_s2,
    ing_wend_eras_s2
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Receive port
  input wire rx_in_valid;
  input wire rx_in_soc;
  input wire [DATA_W-1:0] rx_in_data;
  input wire [LANES-1:0] rx_in_erase;

  // Code registers
  input wire reg_rx_pend_valid;
  input wire [CODE_W-1:0] reg_rx_pend_code;
  output wire ing_code_take;
  output wire [CODE_W-1:0] ing_code_active;

  // Timebase
  output wire [TS_W-1:0] ing_ts_now;

  // Delay-buffer write and row tags
  output wire ing_row_wr_s1;
  output wire [ROW_W-1:0] ing_row_addr_s1;
  output wire [DATA_W-1:0] ing_row_data_s1;
  output wire ing_row_first_s1;
  output wire ing_row_detect_s1;
  output wire [TS_W-1:0] ing_row_ts_s1;
  output wire ing_stray_s1;

  // Beats and word-end records to the syndrome unit
  output wire ing_beat_valid_s2;
  output wire ing_beat_first_s2;
  output wire [DATA_W-1:0] ing_beat_data_s2;
  output wire ing_wend_valid_s2;
  output wire [WD_W-1:0] ing_wend_desc_s2;
  output wire [NSYN*SYM_W-1:0] ing_wend_eras_s2;

endmodule
