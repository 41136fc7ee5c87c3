// Assertions bound into every acf_syndrome instance
module acf_syndrome_chk #(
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
    in_beat_valid,
    in_beat_first,
    in_wend_valid,
    in_wend_desc,
    syn_end_valid,
    syn_end_desc,
    syn_end_zero,
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_syn
);

  `include "acf_defs.vh"
  input logic clk;
  input logic rst_n;
  input logic in_beat_valid;
  input logic in_beat_first;
  input logic in_wend_valid;
  input logic [WD_W-1:0] in_wend_desc;
  input logic syn_end_valid;
  input logic [WD_W-1:0] syn_end_desc;
  input logic syn_end_zero;
  input logic syn_rec_valid;
  input logic [WD_W-1:0] syn_rec_desc;
  input logic [NSYN*SYM_W-1:0] syn_rec_syn;

  logic [ T_W-1:0] rec_t;
  logic [NSYN-1:0] rec_nonzero;

  assign rec_t = syn_rec_desc[WD_T+:T_W];

  always_comb begin
    for (int j = 0; j < NSYN; j++) begin
      rec_nonzero[j] = (syn_rec_syn[j*SYM_W+:SYM_W] != '0) && (j < 2 * rec_t);
    end
  end

  // Upstream framing
  a_complete_end_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_wend_valid && !in_wend_desc[WD_CUT] |-> in_beat_valid && !in_beat_first);

  a_cut_end_on_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_wend_valid && in_wend_desc[WD_CUT] |-> in_beat_valid && in_beat_first);

  // Fixed latency
  a_record_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) in_wend_valid |-> ##2 syn_rec_valid);

  a_record_has_end :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rec_valid |-> $past(in_wend_valid, 2));

  a_descriptor_kept :
  assert property (@(posedge clk) disable iff (!rst_n) in_wend_valid |-> ##2 syn_rec_desc == $past(
      in_wend_desc, 2
  ));

  // Word end a cycle ahead of the record
  a_end_before_record :
  assert property (@(posedge clk) disable iff (!rst_n) syn_end_valid |-> ##1 syn_rec_valid);

  a_end_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) syn_end_valid |-> ##1 syn_rec_desc == $past(
      syn_end_desc
  ));

  // The pad scaling keeps zero sums zero, so the record's syndromes decide the flag
  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n) syn_end_valid |-> ##1 $past(
      syn_end_zero
  ) == (rec_nonzero == '0));

  c_zero_record :
  cover property (@(posedge clk) disable iff (!rst_n) syn_end_valid && syn_end_zero);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_wend_valid ##1 in_beat_valid && in_beat_first);

endmodule

bind acf_syndrome acf_syndrome_chk #(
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
) u_syndrome_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_beat_valid(in_beat_valid),
    .in_beat_first(in_beat_first),
    .in_wend_valid(in_wend_valid),
    .in_wend_desc(in_wend_desc),
    .syn_end_valid(syn_end_valid),
    .syn_end_desc(syn_end_desc),
    .syn_end_zero(syn_end_zero),
    .syn_rec_valid(syn_rec_valid),
    .syn_rec_desc(syn_rec_desc),
    .syn_rec_syn(syn_rec_syn)
);
