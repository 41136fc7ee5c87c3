// Transmit encoder: framing, a syndrome instance on the message lanes, the
// parity path and the output buffer, all scheduled from the word's V.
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
  // Left unread in a build without the encoder
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */
  output wire enc_code_take;
  output wire [CODE_W-1:0] enc_code_active;

  // Transmit output
  output wire enc_out_valid;
  output wire enc_out_soc;
  output wire [DATA_W-1:0] enc_out_data;
  output wire enc_out_cut;

  localparam integer ENC_ROW_W = acf_clog2(ENC_ROWS);
  localparam integer TAIL_LANES = 2 * LANES;

  generate
    if (ENCODER_EN != 0) begin : g_encoder
      wire frm_row_wr_s1;
      wire [ENC_ROW_W-1:0] frm_row_addr_s1;
      wire [DATA_W-1:0] frm_row_data_s1;
      wire frm_sched_valid_s1;
      wire [TS_W-1:0] frm_sched_start_s1;
      wire [BEAT_W-1:0] frm_sched_beats_s1;
      wire [ENC_ROW_W-1:0] frm_sched_row_s1;
      wire frm_sched_cut_s1;
      wire frm_beat_valid_s2;
      wire frm_beat_first_s2;
      wire [DATA_W-1:0] frm_beat_data_s2;
      wire frm_wend_valid_s2;
      wire [WD_W-1:0] frm_wend_desc_s2;
      wire syn_rec_valid;
      wire [WD_W-1:0] syn_rec_desc;
      wire [NSYN*SYM_W-1:0] syn_rec_syn;
      wire [TAIL_LANES*SYM_W-1:0] par_tail_data;
      wire [TAIL_LANES-1:0] par_tail_mask;

      acf_enc_frame #(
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
      ) u_frame (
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
          .frm_row_wr_s1(frm_row_wr_s1),
          .frm_row_addr_s1(frm_row_addr_s1),
          .frm_row_data_s1(frm_row_data_s1),
          .frm_sched_valid_s1(frm_sched_valid_s1),
          .frm_sched_start_s1(frm_sched_start_s1),
          .frm_sched_beats_s1(frm_sched_beats_s1),
          .frm_sched_row_s1(frm_sched_row_s1),
          .frm_sched_cut_s1(frm_sched_cut_s1),
          .frm_beat_valid_s2(frm_beat_valid_s2),
          .frm_beat_first_s2(frm_beat_first_s2),
          .frm_beat_data_s2(frm_beat_data_s2),
          .frm_wend_valid_s2(frm_wend_valid_s2),
          .frm_wend_desc_s2(frm_wend_desc_s2)
      );

      // The erasure list is not needed here, so this instance is built
      // without it.
      acf_syndrome #(
          .SYM_W(SYM_W),
          .LANES(LANES),
          .T_MAX(T_MAX),
          .N_MAX(N_MAX),
          .FIELD_POLY(FIELD_POLY),
          .FCR(FCR),
          .ERASURE_EN(0),
          .ENCODER_EN(ENCODER_EN),
          .DETECT_EN(DETECT_EN),
          .HISTOGRAM_EN(HISTOGRAM_EN)
      ) u_syndrome (
          .clk(clk),
          .rst_n(rst_n),
          .in_beat_valid(frm_beat_valid_s2),
          .in_beat_first(frm_beat_first_s2),
          .in_beat_data(frm_beat_data_s2),
          .in_wend_valid(frm_wend_valid_s2),
          .in_wend_desc(frm_wend_desc_s2),
          .in_wend_eras({NSYN * SYM_W{1'b0}}),
          .syn_rec_valid(syn_rec_valid),
          .syn_rec_desc(syn_rec_desc),
          .syn_rec_syn(syn_rec_syn),
          // The parity path reads neither the erasure list nor the zero flag
          /* verilator lint_off PINCONNECTEMPTY */
          .syn_end_valid(),
          .syn_end_desc(),
          .syn_end_zero(),
          .syn_rec_eras()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      acf_enc_parity #(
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
      ) u_parity (
          .clk(clk),
          .rst_n(rst_n),
          .syn_rec_valid(syn_rec_valid),
          .syn_rec_desc(syn_rec_desc),
          .syn_rec_syn(syn_rec_syn),
          .par_tail_data(par_tail_data),
          .par_tail_mask(par_tail_mask)
      );

      acf_enc_out #(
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
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .ing_ts_now(ing_ts_now),
          .frm_row_wr_s1(frm_row_wr_s1),
          .frm_row_addr_s1(frm_row_addr_s1),
          .frm_row_data_s1(frm_row_data_s1),
          .frm_sched_valid_s1(frm_sched_valid_s1),
          .frm_sched_start_s1(frm_sched_start_s1),
          .frm_sched_beats_s1(frm_sched_beats_s1),
          .frm_sched_row_s1(frm_sched_row_s1),
          .frm_sched_cut_s1(frm_sched_cut_s1),
          .par_tail_data(par_tail_data),
          .par_tail_mask(par_tail_mask),
          .enc_out_valid(enc_out_valid),
          .enc_out_soc(enc_out_soc),
          .enc_out_data(enc_out_data),
          .enc_out_cut(enc_out_cut)
      );
    end else begin : g_no_encoder
      assign enc_code_take = 1'b0;
      assign enc_code_active = {CODE_W{1'b0}};
      assign enc_out_valid = 1'b0;
      assign enc_out_soc = 1'b0;
      assign enc_out_data = {DATA_W{1'b0}};
      assign enc_out_cut = 1'b0;
    end
  endgenerate

endmodule
