// Assertions bound into every acf_ingress instance
module acf_ingress_chk #(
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
    reg_rx_pend_valid,
    ing_code_take,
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

  input logic clk;
  input logic rst_n;
  input logic rx_in_valid;
  input logic rx_in_soc;
  input logic reg_rx_pend_valid;
  input logic ing_code_take;
  input logic [TS_W-1:0] ing_ts_now;
  input logic ing_row_wr_s1;
  input logic [ROW_W-1:0] ing_row_addr_s1;
  input logic [DATA_W-1:0] ing_row_data_s1;
  input logic ing_row_first_s1;
  input logic ing_row_detect_s1;
  input logic [TS_W-1:0] ing_row_ts_s1;
  input logic ing_stray_s1;
  input logic ing_beat_valid_s2;
  input logic ing_beat_first_s2;
  input logic [DATA_W-1:0] ing_beat_data_s2;
  input logic ing_wend_valid_s2;
  input logic [WD_W-1:0] ing_wend_desc_s2;
  input logic [NSYN*SYM_W-1:0] ing_wend_eras_s2;

  // Record fields
  logic [SEQ_W-1:0] rec_seq;
  logic [TS_W-1:0] rec_vts;
  logic [BEAT_W-1:0] rec_k;
  logic [ROW_W-1:0] rec_row;
  logic [N_W-1:0] rec_n;
  logic [T_W-1:0] rec_t;
  logic rec_det;
  logic [BEAT_W-1:0] rec_b;
  logic [LANE_W-1:0] rec_pad;
  logic rec_cut;
  logic [F_W-1:0] rec_f;
  logic rec_iter;
  logic [SLOT_W-1:0] rec_slot;

  assign rec_seq  = ing_wend_desc_s2[WD_SEQ+:SEQ_W];
  assign rec_vts  = ing_wend_desc_s2[WD_VTS+:TS_W];
  assign rec_k    = ing_wend_desc_s2[WD_K+:BEAT_W];
  assign rec_row  = ing_wend_desc_s2[WD_ROW+:ROW_W];
  assign rec_n    = ing_wend_desc_s2[WD_N+:N_W];
  assign rec_t    = ing_wend_desc_s2[WD_T+:T_W];
  assign rec_det  = ing_wend_desc_s2[WD_DET];
  assign rec_b    = ing_wend_desc_s2[WD_B+:BEAT_W];
  assign rec_pad  = ing_wend_desc_s2[WD_PAD+:LANE_W];
  assign rec_cut  = ing_wend_desc_s2[WD_CUT];
  assign rec_f    = ing_wend_desc_s2[WD_F+:F_W];
  assign rec_iter = ing_wend_desc_s2[WD_ITER];
  assign rec_slot = ing_wend_desc_s2[WD_SLOT+:SLOT_W];

  // History
  logic live_q;
  logic row_seen_q;
  logic [ROW_W-1:0] row_last_q;
  logic row_wr_q;
  logic row_first_q;
  logic row_det_q;
  logic [ROW_W-1:0] row_addr_q;
  logic [TS_W-1:0] row_ts_q;
  logic [DATA_W-1:0] row_data_q;
  logic rec_seen_q;
  logic [SEQ_W-1:0] seq_last_q;
  logic iter_seen_q;
  logic [SLOT_W-1:0] slot_last_q;
  logic open_q;
  logic [BEAT_W-1:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      row_seen_q <= 1'b0;
      row_last_q <= '0;
      row_wr_q <= 1'b0;
      row_first_q <= 1'b0;
      row_det_q <= 1'b0;
      row_addr_q <= '0;
      row_ts_q <= '0;
      rec_seen_q <= 1'b0;
      seq_last_q <= '0;
      iter_seen_q <= 1'b0;
      slot_last_q <= '0;
      open_q <= 1'b0;
      beats_q <= '0;
    end else begin
      live_q <= 1'b1;
      row_wr_q <= ing_row_wr_s1;
      row_first_q <= ing_row_first_s1;
      row_addr_q <= ing_row_addr_s1;
      row_ts_q <= ing_row_ts_s1;
      if (ing_row_wr_s1) begin
        row_seen_q <= 1'b1;
        row_last_q <= ing_row_addr_s1;
        row_det_q  <= ing_row_detect_s1;
      end
      if (ing_wend_valid_s2) begin
        rec_seen_q <= 1'b1;
        seq_last_q <= rec_seq;
        if (rec_iter) begin
          iter_seen_q <= 1'b1;
          slot_last_q <= rec_slot;
        end
      end
      if (ing_beat_valid_s2) begin
        if (ing_beat_first_s2) begin
          open_q  <= 1'b1;
          beats_q <= 1;
        end else begin
          beats_q <= beats_q + 1'b1;
        end
      end
      if (ing_wend_valid_s2 && !rec_cut) open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    row_data_q <= ing_row_data_s1;
  end

  // Beat data against the row, with pad lanes zeroed on a complete last beat
  logic beat_data_ok;
  logic list_ok;

  always_comb begin
    beat_data_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ing_wend_valid_s2 && !rec_cut && lane >= LANES - int'(rec_pad)) begin
        if (ing_beat_data_s2[lane*SYM_W+:SYM_W] != '0) beat_data_ok = 1'b0;
      end else if (ing_beat_data_s2[lane*SYM_W+:SYM_W] != row_data_q[lane*SYM_W+:SYM_W]) begin
        beat_data_ok = 1'b0;
      end
    end
  end

  // Locators are never zero, and the list is zero past F
  always_comb begin
    list_ok = 1'b1;
    for (int slot = 0; slot < NSYN; slot++) begin
      if ((slot < int'(rec_f)) != (ing_wend_eras_s2[slot*SYM_W+:SYM_W] != '0)) list_ok = 1'b0;
    end
  end

  // Timebase
  a_ts_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q |-> ing_ts_now == $past(ing_ts_now) + 1'b1);

  // Code switch
  a_take_at_soc :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_code_take == (rx_in_valid && rx_in_soc && reg_rx_pend_valid));

  // Delay-buffer writes
  a_row_first_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_row_wr_s1 && !row_seen_q |-> ing_row_addr_s1 == '0);

  a_row_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_row_wr_s1 && row_seen_q |-> ing_row_addr_s1 == row_last_q + 1'b1);

  a_row_detect_per_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_row_wr_s1 && !ing_row_first_s1 |-> ing_row_detect_s1 == row_det_q);

  a_record_detect :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && !rec_cut |-> rec_det == row_det_q);

  a_stray_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ing_stray_s1 && ing_row_wr_s1));

  if (DETECT_EN == 0) begin : g_no_detect
    a_no_detect_build :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ing_row_detect_s1 && !(ing_wend_valid_s2 && rec_det));
  end

  // Beats to the syndrome unit
  a_beat_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q |-> ing_beat_valid_s2 == row_wr_q);

  a_beat_first_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_beat_valid_s2 |-> ing_beat_first_s2 == row_first_q);

  a_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_beat_valid_s2 |-> beat_data_ok);

  a_continue_in_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_beat_valid_s2 && !ing_beat_first_s2 |-> open_q);

  // One record per word
  a_end_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |-> ing_beat_valid_s2 && open_q);

  a_cut_on_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |-> ing_beat_first_s2 == rec_cut);

  a_first_closes_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_beat_first_s2 && open_q |-> ing_wend_valid_s2 && rec_cut);

  a_k_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && !rec_cut |-> rec_k == rec_b && rec_k == beats_q + 1'b1);

  a_k_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && rec_cut |-> rec_k >= 1 && rec_k < rec_b && rec_k == beats_q);

  // Record fields
  a_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |-> int'(rec_b) * LANES == int'(rec_n) + int'(rec_pad));

  a_vts :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |->
      rec_vts == TS_W'(int'(row_ts_q) - int'(rec_k) + (rec_cut ? 0 : 1)));

  a_row_of_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |->
      rec_row == ROW_W'(int'(row_addr_q) - int'(rec_k) + (rec_cut ? 0 : 1)));

  a_seq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && !rec_seen_q |-> rec_seq == '0);

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && rec_seen_q |-> rec_seq == seq_last_q + 1'b1);

  a_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && rec_iter && !iter_seen_q |-> rec_slot == '0);

  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 && rec_iter && iter_seen_q |-> rec_slot == slot_last_q + 1'b1);

  a_iter_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |-> rec_iter == (!rec_det && !rec_cut && int'(rec_f) <= 2 * int'(rec_t)));

  // Erasures
  a_list_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_wend_valid_s2 |-> list_ok);

  if (ERASURE_EN == 0) begin : g_no_erasure
    a_no_erasure_build :
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_wend_valid_s2 |-> rec_f == '0);
  end

  c_cut : cover property (@(posedge clk) disable iff (!rst_n) ing_wend_valid_s2 && rec_cut);

  c_f_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) ing_wend_valid_s2 && int'(rec_f) == NSYN + 1);

  c_stray : cover property (@(posedge clk) disable iff (!rst_n) ing_stray_s1);

endmodule

bind acf_ingress acf_ingress_chk #(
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
) u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_in_valid(rx_in_valid),
    .rx_in_soc(rx_in_soc),
    .reg_rx_pend_valid(reg_rx_pend_valid),
    .ing_code_take(ing_code_take),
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
