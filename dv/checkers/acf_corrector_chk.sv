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
    ing_row_first_s1,
    ing_row_ts_s1,
    syn_end_valid,
    syn_end_desc,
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
    walk_done,
    cor_out_valid,
    cor_out_soc,
    cor_sts_valid,
    cor_sts_detect
);

  `include "acf_defs.vh"
  input logic clk;
  input logic rst_n;
  input logic [TS_W-1:0] ing_ts_now;
  input logic ing_row_wr_s1;
  input logic [ROW_W-1:0] ing_row_addr_s1;
  input logic ing_row_first_s1;
  input logic [TS_W-1:0] ing_row_ts_s1;
  input logic syn_end_valid;
  input logic [WD_W-1:0] syn_end_desc;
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
  input logic cor_out_valid;
  input logic cor_out_soc;
  input logic cor_sts_valid;
  input logic cor_sts_detect;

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

  assign rec_seq  = syn_end_desc[WD_SEQ+:SEQ_W];
  assign rec_due  = syn_end_desc[WD_VTS+:TS_W] + DUE_OFFSET[TS_W-1:0];
  assign head_late = ing_ts_now - due[rd_seq];
  assign rec_lead = rec_due - ing_ts_now;

  always_ff @(posedge clk) begin
    if (syn_end_valid) due[rec_seq] <= rec_due;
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
    syn_end_valid |-> !sched_valid[rec_seq]);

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
    syn_end_valid && !(DETECT_EN != 0 && syn_end_desc[WD_DET]) |->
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

  // Word status timing, in cycles counted here. E is the input cycle of a
  // complete word's last beat and c that of a cut word's cutting SOC, both
  // taken from the row stamps.
  longint unsigned cycle;
  longint unsigned row_arrival[ROWS];
  logic row_first_seen[ROWS];
  logic word_known[WORDS];
  logic word_cut[WORDS];
  logic word_detect[WORDS];
  int unsigned word_k[WORDS];
  longint unsigned word_end[WORDS];
  int unsigned word_out_beats[WORDS];
  longint unsigned word_out_last[WORDS];
  logic [SEQ_W-1:0] out_seq;
  logic out_any;
  logic [SEQ_W-1:0] sts_word;
  logic sts_any;
  longint unsigned sts_last;

  logic [TS_W-1:0] row_age;
  logic [ROW_W-1:0] rec_last_row;
  logic [ROW_W-1:0] rec_next_row;
  logic [BEAT_W-1:0] rec_k;
  logic rec_cut;
  longint unsigned rec_end;
  logic [SEQ_W-1:0] beat_seq;
  int unsigned beats_now;
  longint unsigned last_out;
  longint unsigned detect_bound;

  assign row_age = ing_ts_now - ing_row_ts_s1;
  assign rec_k = syn_end_desc[WD_K+:BEAT_W];
  assign rec_cut = syn_end_desc[WD_CUT];
  assign rec_last_row = syn_end_desc[WD_ROW+:ROW_W] + ROW_W'(rec_k) - 1'b1;
  assign rec_next_row = rec_last_row + 1'b1;
  assign rec_end = rec_cut ? row_arrival[rec_next_row] : row_arrival[rec_last_row];
  assign beat_seq = (cor_out_soc || !out_any) ? out_seq : out_seq - 1'b1;

  // The status word's beats and last output beat, counting this cycle's beat
  always_comb begin
    beats_now = word_out_beats[sts_word];
    last_out  = word_out_last[sts_word];
    if (cor_out_valid && beat_seq == sts_word) begin
      beats_now = (cor_out_soc ? 0 : beats_now) + 1;
      last_out  = cycle;
    end
    detect_bound = last_out;
    if (sts_any && sts_last + 1 > detect_bound) detect_bound = sts_last + 1;
    if (word_cut[sts_word] && word_end[sts_word] + D_BYPASS > detect_bound) begin
      detect_bound = word_end[sts_word] + D_BYPASS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      out_seq <= '0;
      out_any <= 1'b0;
      sts_word <= '0;
      sts_any <= 1'b0;
      sts_last <= 0;
      for (int w = 0; w < WORDS; w++) begin
        word_known[w] <= 1'b0;
        word_out_beats[w] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      if (ing_row_wr_s1) begin
        row_arrival[ing_row_addr_s1] <= cycle - row_age;
        row_first_seen[ing_row_addr_s1] <= ing_row_first_s1;
      end
      if (syn_end_valid) begin
        word_known[rec_seq] <= 1'b1;
        word_cut[rec_seq] <= rec_cut;
        word_detect[rec_seq] <= DETECT_EN != 0 && syn_end_desc[WD_DET];
        word_k[rec_seq] <= rec_k;
        word_end[rec_seq] <= rec_end;
      end
      if (cor_out_valid) begin
        out_any <= 1'b1;
        word_out_last[beat_seq] <= cycle;
        word_out_beats[beat_seq] <= cor_out_soc ? 1 : word_out_beats[beat_seq] + 1;
        if (cor_out_soc) out_seq <= out_seq + 1'b1;
      end
      // A status retires its word, so a reused sequence number starts from zero beats
      if (cor_sts_valid) begin
        word_known[sts_word] <= 1'b0;
        word_out_beats[sts_word] <= 0;
        sts_word <= sts_word + 1'b1;
        sts_any <= 1'b1;
        sts_last <= cycle;
      end
    end
  end

  a_word_end_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_end_valid |-> cycle == rec_end + SYN_DELAY - 1);

  a_cut_by_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_end_valid && rec_cut |-> row_first_seen[rec_next_row]);

  a_status_of_known_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_sts_valid |-> word_known[sts_word] && cor_sts_detect == word_detect[sts_word]);

  a_detect_status_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_sts_valid && cor_sts_detect |-> beats_now == word_k[sts_word]);

  a_detect_status_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_sts_valid && cor_sts_detect |-> cycle <= detect_bound);

  a_correct_status_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    cor_sts_valid && !cor_sts_detect |->
      beats_now == word_k[sts_word] && !(cor_out_valid && beat_seq == sts_word) &&
      cycle == last_out + 2);

  c_detect_status_with_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
    cor_sts_valid && cor_sts_detect && cor_out_valid && beat_seq == sts_word);

  c_cut_detect_status_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
    cor_sts_valid && cor_sts_detect && word_cut[sts_word] &&
      cycle == word_end[sts_word] + D_BYPASS && cycle > last_out);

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
    .ing_row_first_s1(ing_row_first_s1),
    .ing_row_ts_s1(ing_row_ts_s1),
    .syn_end_valid(syn_end_valid),
    .syn_end_desc(syn_end_desc),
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
    .walk_done(walk_done),
    .cor_out_valid(cor_out_valid),
    .cor_out_soc(cor_out_soc),
    .cor_sts_valid(cor_sts_valid),
    .cor_sts_detect(cor_sts_detect)
);
