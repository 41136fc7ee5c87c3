// Assertions bound into every acf_corrector instance
module acf_corrector_chk #(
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
    syn_rec_valid,
    syn_rec_desc,
    fny_err_wr,
    fny_err_row,
    row_full,
    sched_valid,
    sched_iter,
    vrd_valid,
    rd_ptr,
    rd_seq,
    rd_issue,
    rd_burst,
    rd_burst_go,
    rd_word_seq,
    head_full,
    head_first,
    head_detect,
    s1_valid,
    s1_first,
    s1_last,
    s1_detect,
    sts_seq,
    cor_emit,
    det_emit,
    walk_valid,
    walk_detect,
    walk_done
);

  `include "acf_defs.vh"
  input logic clk;
  input logic rst_n;
  input logic [TS_W-1:0] ing_ts_now;
  input logic ing_row_wr_s1;
  input logic [ROW_W-1:0] ing_row_addr_s1;
  input logic syn_rec_valid;
  input logic [WD_W-1:0] syn_rec_desc;
  input logic fny_err_wr;
  input logic [ROW_W-1:0] fny_err_row;
  input logic [ROWS-1:0] row_full;
  input logic [WORDS-1:0] sched_valid;
  input logic [WORDS-1:0] sched_iter;
  input logic [WORDS-1:0] vrd_valid;
  input logic [ROW_W-1:0] rd_ptr;
  input logic [SEQ_W-1:0] rd_seq;
  input logic rd_issue;
  input logic rd_burst;
  input logic rd_burst_go;
  input logic [SEQ_W-1:0] rd_word_seq;
  input logic head_full;
  input logic head_first;
  input logic head_detect;
  input logic s1_valid;
  input logic s1_first;
  input logic s1_last;
  input logic s1_detect;
  input logic [SEQ_W-1:0] sts_seq;
  input logic cor_emit;
  input logic det_emit;
  input logic walk_valid;
  input logic walk_detect;
  input logic walk_done;

  localparam integer DUE_OFFSET = LATENCY - READ_LEAD;
  localparam [TS_W-1:0] HALF_TS = 1 << (TS_W - 1);

  logic [SEQ_W-1:0] rec_seq;
  logic [TS_W-1:0] rec_due;
  logic [TS_W-1:0] due[WORDS];
  logic [TS_W-1:0] head_late;
  logic [TS_W-1:0] rec_lead;
  logic [SEQ_W-1:0] seq_s2;
  logic [SEQ_W-1:0] seq_s3;
  logic [SEQ_W-1:0] seq_s1;

  assign rec_seq  = syn_rec_desc[WD_SEQ+:SEQ_W];
  assign rec_due  = syn_rec_desc[WD_VTS+:TS_W] + DUE_OFFSET[TS_W-1:0];
  assign head_late = ing_ts_now - due[rd_seq];
  assign rec_lead = rec_due - ing_ts_now;

  always_ff @(posedge clk) begin
    if (syn_rec_valid) due[rec_seq] <= rec_due;
    seq_s1 <= rd_word_seq;
    seq_s2 <= seq_s1;
    seq_s3 <= seq_s2;
  end

  // Storage
  a_row_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_row_wr_s1 |-> !row_full[ing_row_addr_s1]);

  a_word_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_rec_valid |-> !sched_valid[rec_seq]);

  a_error_row_not_on_ingress_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ing_row_wr_s1 && fny_err_wr && ing_row_addr_s1 == fny_err_row));

  a_error_row_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fny_err_wr |-> row_full[fny_err_row] && !(rd_issue && rd_ptr == fny_err_row));

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_issue |-> row_full[rd_ptr]);

  // Correct-mode schedule
  a_record_before_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_rec_valid && !(DETECT_EN != 0 && syn_rec_desc[WD_DET]) |->
      rec_lead != 0 && rec_lead < HALF_TS);

  a_burst_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rd_burst && head_full && head_first && !head_detect && sched_valid[rd_seq] |->
      head_late == 0 || head_late >= HALF_TS);

  a_verdict_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_burst_go && sched_iter[rd_seq] |-> vrd_valid[rd_seq]);

  a_burst_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && !s1_detect && !s1_last |=> s1_valid && !s1_detect && !s1_first);

  a_burst_rows_in_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_burst |-> !head_first && !head_detect);

  // Status order
  a_status_has_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_emit |-> sched_valid[sts_seq]);

  a_detect_status_has_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_emit |-> walk_valid);

  a_status_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_emit |-> seq_s3 == sts_seq);

  a_no_status_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_emit |-> !(walk_valid && walk_detect && walk_done));

  c_detect_after_correct :
  cover property (@(posedge clk) disable iff (!rst_n)
    cor_emit ##1 det_emit);

  c_detect_status_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    det_emit ##1 det_emit);

  // Peak rows and words held
  int peak_rows = 0;
  int peak_words = 0;
  always @(posedge clk) begin
    if (rst_n && $countones(row_full) > peak_rows) peak_rows = $countones(row_full);
    if (rst_n && $countones(sched_valid) > peak_words) peak_words = $countones(sched_valid);
  end

  final $display("acf_corrector_chk: peak rows %0d of %0d, peak word schedule %0d of %0d",
                 peak_rows, ROWS, peak_words, WORDS);

endmodule

bind acf_corrector acf_corrector_chk #(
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
) u_corrector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ing_ts_now(ing_ts_now),
    .ing_row_wr_s1(ing_row_wr_s1),
    .ing_row_addr_s1(ing_row_addr_s1),
    .syn_rec_valid(syn_rec_valid),
    .syn_rec_desc(syn_rec_desc),
    .fny_err_wr(fny_err_wr),
    .fny_err_row(fny_err_row),
    .row_full(row_full),
    .sched_valid(sched_valid),
    .sched_iter(sched_iter),
    .vrd_valid(vrd_valid),
    .rd_ptr(rd_ptr),
    .rd_seq(rd_seq),
    .rd_issue(rd_issue),
    .rd_burst(rd_burst),
    .rd_burst_go(rd_burst_go),
    .rd_word_seq(rd_word_seq),
    .head_full(head_full),
    .head_first(head_first),
    .head_detect(head_detect),
    .s1_valid(s1_valid),
    .s1_first(s1_first),
    .s1_last(s1_last),
    .s1_detect(s1_detect),
    .sts_seq(sts_seq),
    .cor_emit(cor_emit),
    .det_emit(det_emit),
    .walk_valid(walk_valid),
    .walk_detect(walk_detect),
    .walk_done(walk_done)
);
