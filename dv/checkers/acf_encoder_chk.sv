// Assertions bound into the encoder and its output stage
module acf_encoder_chk #(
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
    tx_in_valid,
    tx_in_soc,
    reg_tx_pend_valid,
    enc_code_take,
    enc_code_active,
    enc_out_valid,
    enc_out_soc,
    enc_out_data,
    enc_out_cut
);

  `include "acf_defs.vh"
  input logic clk;
  input logic rst_n;
  input logic tx_in_valid;
  input logic tx_in_soc;
  input logic reg_tx_pend_valid;
  input logic enc_code_take;
  input logic [CODE_W-1:0] enc_code_active;
  input logic enc_out_valid;
  input logic enc_out_soc;
  input logic [DATA_W-1:0] enc_out_data;
  input logic enc_out_cut;

  // Code switch
  a_take_at_soc :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_code_take == (ENCODER_EN != 0 && tx_in_valid && tx_in_soc && reg_tx_pend_valid));

  a_active_no_limit :
  assert property (@(posedge clk) disable iff (!rst_n) enc_code_active[CODE_W-1:CD_LIM] == '0);

  // Output framing
  a_soc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_soc |-> enc_out_valid);

  a_cut_valid :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_cut |-> enc_out_valid);

  a_idle_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !enc_out_valid |-> enc_out_data == '0);

  a_word_is_burst :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_valid && !enc_out_soc |-> $past(
      enc_out_valid
  ) && enc_out_cut == $past(
      enc_out_cut
  ));

  // Build without the encoder
  if (ENCODER_EN == 0) begin : g_off
    a_outputs_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !enc_out_valid && !enc_out_soc && !enc_out_cut && enc_out_data == '0 &&
      !enc_code_take && enc_code_active == '0);
  end

  c_cut_word :
  cover property (@(posedge clk) disable iff (!rst_n) enc_out_soc && enc_out_cut);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    enc_out_valid && !enc_out_soc ##1 enc_out_soc);

endmodule

module acf_enc_out_chk #(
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
    frm_row_wr_s1,
    frm_sched_valid_s1,
    frm_sched_beats_s1,
    book_busy,
    out_hit,
    seq_busy,
    rd_go
);

  `include "acf_defs.vh"
  localparam integer ENC_ROW_W = acf_clog2(ENC_ROWS);

  input logic clk;
  input logic rst_n;
  input logic frm_row_wr_s1;
  input logic frm_sched_valid_s1;
  input logic [BEAT_W-1:0] frm_sched_beats_s1;
  input logic book_busy;
  input logic out_hit;
  input logic seq_busy;
  input logic rd_go;

  // Rows written and not yet read
  int rows_held;
  int rows_peak = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rows_held <= 0;
    else rows_held <= rows_held + int'(frm_row_wr_s1) - int'(rd_go);
  end

  always_ff @(posedge clk) begin
    if (rows_held > rows_peak) rows_peak <= rows_held;
  end

  final $display("%m: output buffer peak %0d of %0d rows", rows_peak, ENC_ROWS);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_held <= ENC_ROWS);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_go |-> rows_held > 0);

  // Schedule
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) frm_sched_valid_s1 |-> !book_busy);

  a_word_has_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_sched_valid_s1 |-> frm_sched_beats_s1 != '0);

  a_bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) out_hit |-> !seq_busy);

endmodule

bind acf_encoder acf_encoder_chk #(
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
) u_encoder_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_in_valid(tx_in_valid),
    .tx_in_soc(tx_in_soc),
    .reg_tx_pend_valid(reg_tx_pend_valid),
    .enc_code_take(enc_code_take),
    .enc_code_active(enc_code_active),
    .enc_out_valid(enc_out_valid),
    .enc_out_soc(enc_out_soc),
    .enc_out_data(enc_out_data),
    .enc_out_cut(enc_out_cut)
);

bind acf_enc_out acf_enc_out_chk #(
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
) u_enc_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frm_row_wr_s1(frm_row_wr_s1),
    .frm_sched_valid_s1(frm_sched_valid_s1),
    .frm_sched_beats_s1(frm_sched_beats_s1),
    .book_busy(out_slot_valid[book_slot]),
    .out_hit(out_hit),
    .seq_busy(seq_busy),
    .rd_go(rd_go)
);
