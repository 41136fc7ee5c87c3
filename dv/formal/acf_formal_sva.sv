// Formal properties as concurrent assertions, for simulation at the formal size

// Solver: record protocol, engine ownership, queue bounds, issue order and writes
module acf_solver_sva #(
    parameter int SLOT_W = 6,
    parameter int SEQ_W = 7,
    parameter int BEAT_W = 5,
    parameter int T_W = 4,
    parameter int F_W = 5,
    parameter int N_W = 10,
    parameter int LANES = 32,
    parameter int T_MAX = 15,
    parameter int N_MAX = 544,
    parameter int SQ_DEPTH = 16,
    parameter int SQ_CNT_W = 5,
    parameter int DEADLINE = 62
) (
    input logic clk,
    input logic rst_n,
    input logic rec_valid,
    input logic rec_iter,
    input logic [SEQ_W-1:0] rec_seq,
    input logic [SLOT_W-1:0] rec_slot,
    input logic [N_W-1:0] rec_n,
    input logic [T_W-1:0] rec_t,
    input logic [T_W-1:0] rec_lim,
    input logic [F_W-1:0] rec_f,
    input logic [BEAT_W-1:0] rec_b,
    input logic [1:0] eng_load,
    input logic [1:0] eng_busy,
    input logic [1:0] eng_done,
    input logic [1:0] eng_release,
    input logic [SLOT_W-1:0] issue_slot,
    input logic q_push,
    input logic q_pop,
    input logic [SQ_CNT_W-1:0] q_count,
    input logic wr_en,
    input logic [SLOT_W-1:0] wr_slot
);

  localparam int SLOTS = 1 << SLOT_W;
  localparam int LONG_AGO = 1 << 16;

  logic [SEQ_W-1:0] seq_next;
  logic [SLOT_W-1:0] slot_next;
  logic [SLOT_W-1:0] issue_next;
  logic [SLOT_W-1:0] waiting;
  logic [SLOTS-1:0] pending;
  int unsigned iter_gap;
  int unsigned cycle;
  int unsigned due[SLOTS];
  logic late;
  int unsigned checks = 0;
  int unsigned failures = 0;

  // Held slots past their deadline
  always_comb begin
    late = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pending[slot] && cycle > due[slot]) late = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next <= '0;
      slot_next <= '0;
      issue_next <= '0;
      waiting <= '0;
      pending <= '0;
      iter_gap <= LONG_AGO;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (rec_valid) seq_next <= seq_next + 1'b1;
      if (rec_iter) begin
        slot_next <= slot_next + 1'b1;
        due[rec_slot] <= cycle + DEADLINE - rec_b;
      end
      iter_gap <= rec_iter ? 1 : (iter_gap < LONG_AGO ? iter_gap + 1 : LONG_AGO);
      if (|eng_load) issue_next <= issue_next + 1'b1;
      waiting <= waiting + rec_iter - (|eng_load);
      pending <= (pending | (rec_iter ? SLOTS'(1) << rec_slot : '0)) &
          ~(wr_en ? SLOTS'(1) << wr_slot : '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_en) checks <= checks + 1;
  end

  function automatic void report_failure(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // Record protocol that the solver proof assumes
  a_rec_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_seq == seq_next)
  else report_failure("a_rec_seq");
  a_rec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rec_iter |-> rec_slot == slot_next)
  else report_failure("a_rec_slot");
  a_rec_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rec_iter |-> iter_gap >= rec_b)
  else report_failure("a_rec_gap");
  a_rec_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_iter |-> rec_t >= 1 && rec_t <= T_MAX && rec_lim <= rec_t && rec_f <= 2 * rec_t)
  else report_failure("a_rec_code");
  a_rec_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_iter |-> rec_n <= N_MAX && rec_n > LANES * rec_t &&
      rec_n > LANES * (rec_b - 1) && rec_n <= LANES * rec_b)
  else report_failure("a_rec_shape");

  // Engine ownership
  for (genvar eng = 0; eng < 2; eng++) begin : g_eng
    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n) eng_load[eng] |-> !eng_busy[eng] || eng_release[eng])
    else report_failure("a_load_free");
    a_release_done :
    assert property (@(posedge clk) disable iff (!rst_n) eng_release[eng] |-> eng_done[eng])
    else report_failure("a_release_done");
  end

  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_load[0] && eng_load[1]))
  else report_failure("a_one_load");

  // Input queue
  a_q_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count <= SQ_CNT_W'(SQ_DEPTH))
  else report_failure("a_q_bound");
  a_q_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_push && !q_pop |-> q_count < SQ_CNT_W'(SQ_DEPTH))
  else report_failure("a_q_room");
  a_q_under :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> q_count != '0)
  else report_failure("a_q_under");

  // Issue order
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) |eng_load |-> issue_slot == issue_next)
  else report_failure("a_issue_order");
  a_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) |eng_load |-> waiting != '0 || rec_iter)
  else report_failure("a_issue_waiting");

  // One write per word, before its Chien read
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> pending[wr_slot])
  else report_failure("a_write_once");
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rec_iter |-> !pending[rec_slot])
  else report_failure("a_slot_free");
  a_write_due :
  assert property (@(posedge clk) disable iff (!rst_n) !late)
  else report_failure("a_write_due");

endmodule

bind acf_solver acf_solver_sva #(
    .SLOT_W(SLOT_W),
    .SEQ_W(SEQ_W),
    .BEAT_W(BEAT_W),
    .T_W(T_W),
    .F_W(F_W),
    .N_W(N_W),
    .LANES(LANES),
    .T_MAX(T_MAX),
    .N_MAX(N_MAX),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_CNT_W(SQ_CNT_W),
    .DEADLINE(K_CHIEN - SYN_DELAY)
) u_solver_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rec_valid(syn_rec_valid),
    .rec_iter(slv_in_iter),
    .rec_seq(syn_rec_desc[WD_SEQ+:SEQ_W]),
    .rec_slot(syn_rec_desc[WD_SLOT+:SLOT_W]),
    .rec_n(syn_rec_desc[WD_N+:N_W]),
    .rec_t(syn_rec_desc[WD_T+:T_W]),
    .rec_lim(syn_rec_desc[WD_LIM+:T_W]),
    .rec_f(syn_rec_desc[WD_F+:F_W]),
    .rec_b(syn_rec_desc[WD_B+:BEAT_W]),
    .eng_load(slv_eng_load),
    .eng_busy(slv_eng_busy),
    .eng_done(slv_eng_done),
    .eng_release(slv_eng_release),
    .issue_slot(slv_issue_rec[QR_SLOT+:SLOT_W]),
    .q_push(slv_q_push),
    .q_pop(slv_q_pop),
    .q_count(slv_q_count_q),
    .wr_en(slv_wr_en_s1),
    .wr_slot(slv_wr_slot_s1)
);

// Receive path: every word leaves once, whole, in order and on time
module acf_rx_sva #(
    parameter int SYM_W = 10,
    parameter int LANES = 32,
    parameter int T_MAX = 15,
    parameter int N_MAX = 544,
    parameter int ERASURE_EN = 1,
    parameter int DETECT_EN = 1,
    parameter int DATA_W = 320,
    parameter int CODE_W = 20,
    parameter int N_W = 10,
    parameter int T_W = 4,
    parameter int F_W = 5,
    parameter int L_W = 5,
    parameter int BITCNT_W = 9,
    parameter int CD_N = 0,
    parameter int CD_T = 10,
    parameter int CD_DET = 18,
    parameter int LATENCY = 95,
    parameter int D_BYPASS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic rx_in_valid,
    input logic rx_in_soc,
    input logic [DATA_W-1:0] rx_in_data,
    input logic [LANES-1:0] rx_in_erase,
    input logic reg_rx_pend_valid,
    input logic [CODE_W-1:0] reg_rx_pend_code,
    input logic rx_out_valid,
    input logic rx_out_soc,
    input logic [DATA_W-1:0] rx_out_data,
    input logic rx_out_poison,
    input logic rx_sts_valid,
    input logic rx_sts_uncorr,
    input logic rx_sts_detect,
    input logic rx_sts_cut,
    input logic [L_W-1:0] rx_sts_symbols,
    input logic [BITCNT_W-1:0] rx_sts_bits,
    input logic [F_W-1:0] rx_sts_erasures
);

  localparam int B_MAX = (N_MAX + LANES - 1) / LANES;
  localparam int F_SAT = 2 * T_MAX + 1;
  localparam int WORDS = 64;
  localparam int STATUS_LAG = 2;
  localparam int DETECT_STATUS_LAG = 4;
  localparam int CUT_STATUS_LAG = 5;

  // Port framing from the interface specification
  int unsigned now;
  logic [CODE_W-1:0] act_code;
  logic in_open;
  int unsigned in_count;
  int unsigned in_n;
  int unsigned in_t;
  logic in_detect;
  int unsigned in_f;
  int unsigned in_words;
  int unsigned in_socs;
  int unsigned in_beats;

  logic in_soc;
  logic in_cont;
  logic in_accept;
  logic in_cut;
  logic [CODE_W-1:0] soc_code;
  int unsigned cur_n;
  int unsigned cur_t;
  logic cur_detect;
  int unsigned cur_beats;
  int unsigned beat_index;
  logic beat_last;
  int unsigned word_f;

  assign soc_code = reg_rx_pend_valid ? reg_rx_pend_code : act_code;
  assign in_soc = rx_in_valid && rx_in_soc;
  assign in_cont = rx_in_valid && !rx_in_soc && in_open;
  assign in_accept = in_soc || in_cont;
  assign in_cut = in_soc && in_open;
  assign cur_n = in_soc ? int'(soc_code[CD_N+:N_W]) : in_n;
  assign cur_t = in_soc ? int'(soc_code[CD_T+:T_W]) : in_t;
  assign cur_detect = in_soc ? DETECT_EN != 0 && soc_code[CD_DET] : in_detect;
  assign cur_beats = (cur_n + LANES - 1) / LANES;
  assign beat_index = in_soc ? 0 : in_count;
  assign beat_last = in_accept && beat_index + 1 == cur_beats;

  always_comb begin
    word_f = in_soc ? 0 : in_f;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ERASURE_EN != 0 && rx_in_erase[lane] && (!beat_last || LANES * beat_index + lane < cur_n)) begin
        word_f++;
      end
    end
    if (word_f > F_SAT) word_f = F_SAT;
  end

  // Words by SOC order, kept until their status
  logic rec_done[WORDS];
  logic rec_cut[WORDS];
  logic rec_detect[WORDS];
  logic rec_iter[WORDS];
  int unsigned rec_f[WORDS];
  int unsigned rec_k[WORDS];
  int unsigned rec_recv[WORDS];
  int unsigned rec_start[WORDS];
  int unsigned rec_end[WORDS];
  int unsigned rec_arrival[WORDS][B_MAX];
  logic [DATA_W-1:0] rec_data[WORDS][B_MAX];
  int unsigned open_word;

  assign open_word = (in_socs - 1) % WORDS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      act_code <= '0;
      act_code[CD_N+:N_W] <= N_W'(N_MAX);
      act_code[CD_T+:T_W] <= T_W'(T_MAX);
      act_code[CD_T+T_W+:T_W] <= T_W'(T_MAX);
      in_open <= 1'b0;
      in_count <= 0;
      in_n <= 0;
      in_t <= 0;
      in_detect <= 1'b0;
      in_f <= 0;
      in_words <= 0;
      in_socs <= 0;
      in_beats <= 0;
    end else begin
      now <= now + 1;
      if (in_soc && reg_rx_pend_valid) act_code <= reg_rx_pend_code;
      if (in_cut) begin
        rec_done[open_word] <= 1'b1;
        rec_cut[open_word] <= 1'b1;
        rec_k[open_word] <= in_count;
        rec_start[open_word] <= now - in_count;
        rec_end[open_word] <= now - 1;
      end
      if (in_accept) begin
        automatic int unsigned word = in_soc ? in_socs % WORDS : open_word;
        if (in_soc) begin
          rec_done[word] <= 1'b0;
          rec_cut[word] <= 1'b0;
          rec_iter[word] <= 1'b0;
          rec_detect[word] <= cur_detect;
        end
        rec_recv[word] <= beat_index + 1;
        rec_f[word] <= word_f;
        rec_arrival[word][beat_index] <= now;
        rec_data[word][beat_index] <= rx_in_data;
        if (beat_last) begin
          rec_done[word] <= 1'b1;
          rec_iter[word] <= !cur_detect && word_f <= 2 * cur_t;
          rec_k[word] <= cur_beats;
          rec_start[word] <= now + 1 - cur_beats;
          rec_end[word] <= now;
        end
        in_open <= !beat_last;
        in_count <= beat_index + 1;
        in_n <= cur_n;
        in_t <= cur_t;
        in_detect <= cur_detect;
        in_f <= word_f;
        in_beats <= in_beats + 1;
      end
      if (in_soc) in_socs <= in_socs + 1;
      in_words <= in_words + int'(in_cut) + int'(beat_last);
    end
  end

  // Output side
  int unsigned out_words;
  int unsigned out_beats;
  int unsigned out_count;
  int unsigned sts_words;
  int unsigned out_last;
  logic out_any;
  int unsigned out_word;
  int unsigned out_index;
  int unsigned sts_word;
  int unsigned bypass_due;
  int unsigned word_out_last[WORDS];
  logic out_pass;
  logic sts_pass;
  logic status_late;
  int unsigned checks = 0;
  int unsigned failures = 0;

  assign out_word = (rx_out_soc ? out_words : out_words - 1) % WORDS;
  assign out_index = rx_out_soc ? 0 : out_count;
  assign sts_word = sts_words % WORDS;
  assign out_pass = rec_detect[out_word] || rec_done[out_word] && (rec_cut[out_word] || !rec_iter[out_word]);
  assign sts_pass = rec_cut[sts_word] || !rec_iter[sts_word];

  always_comb begin
    bypass_due = rec_arrival[out_word][out_index%B_MAX] + D_BYPASS;
    if (out_any && out_last + 1 > bypass_due) bypass_due = out_last + 1;
  end

  // The oldest word without a status is checked against its deadline
  always_comb begin
    status_late = 1'b0;
    if (sts_words < in_words && rec_done[sts_word]) begin
      if (!rec_detect[sts_word]) begin
        status_late = now > rec_start[sts_word] + LATENCY + rec_k[sts_word] - 1 + STATUS_LAG;
      end else begin
        status_late = now > rec_end[sts_word] + LATENCY + DETECT_STATUS_LAG;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_words <= 0;
      out_beats <= 0;
      out_count <= 0;
      sts_words <= 0;
      out_last <= 0;
      out_any <= 1'b0;
    end else begin
      if (rx_out_valid) begin
        out_words <= out_words + int'(rx_out_soc);
        out_beats <= out_beats + 1;
        out_count <= out_index + 1;
        out_last <= now;
        out_any <= 1'b1;
        word_out_last[out_word] <= now;
      end
      if (rx_sts_valid) sts_words <= sts_words + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_sts_valid) checks <= checks + 1;
  end

  function automatic void report_failure(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // Nothing leaves that did not come in
  a_beat_in :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid |-> out_beats < in_beats)
  else report_failure("a_beat_in");
  a_word_in :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid && rx_out_soc |-> out_words < in_socs)
  else report_failure("a_word_in");
  a_soc_first :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid && !rx_out_soc |-> out_words != 0)
  else report_failure("a_soc_first");
  a_status_in :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sts_valid |-> sts_words < in_words && sts_words < out_words)
  else report_failure("a_status_in");

  // Each word leaves once, whole and in its place
  a_beat_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid |-> out_index < rec_recv[out_word])
  else report_failure("a_beat_arrived");
  a_correct_ended :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid && !rec_detect[out_word] |-> rec_done[out_word])
  else report_failure("a_correct_ended");
  a_word_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && rx_out_soc && out_words != 0 |-> out_count == rec_k[(out_words-1)%WORDS])
  else report_failure("a_word_whole");
  a_status_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid |-> out_words - 1 != sts_words || out_count == rec_k[sts_word])
  else report_failure("a_status_whole");
  a_pass_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && out_pass |-> rx_out_data == rec_data[out_word][out_index%B_MAX])
  else report_failure("a_pass_data");
  a_pass_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && out_pass |-> rx_out_poison == !rec_detect[out_word])
  else report_failure("a_pass_poison");
  a_status_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid |-> rx_sts_cut == rec_cut[sts_word] && rx_sts_detect == rec_detect[sts_word] &&
      rx_sts_erasures == F_W'(rec_f[sts_word]))
  else report_failure("a_status_fields");
  a_status_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid && sts_pass && !rec_detect[sts_word] |->
      rx_sts_uncorr && rx_sts_symbols == '0 && rx_sts_bits == '0)
  else report_failure("a_status_pass");

  // On time
  a_out_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && !rec_detect[out_word] |-> now == rec_start[out_word] + LATENCY + out_index)
  else report_failure("a_out_time");
  a_bypass_time :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid && rec_detect[out_word] |-> now == bypass_due)
  else report_failure("a_bypass_time");
  a_status_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid && !rec_detect[sts_word] |->
      now == rec_start[sts_word] + LATENCY + rec_k[sts_word] - 1 + STATUS_LAG)
  else report_failure("a_status_time");
  a_detect_status_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid && rec_detect[sts_word] |->
      now <= word_out_last[sts_word] + DETECT_STATUS_LAG ||
      rec_cut[sts_word] && now <= rec_end[sts_word] + 1 + CUT_STATUS_LAG)
  else report_failure("a_detect_status_time");
  a_status_due :
  assert property (@(posedge clk) disable iff (!rst_n) !status_late)
  else report_failure("a_status_due");

endmodule

bind acf_rx acf_rx_sva #(
    .SYM_W(SYM_W),
    .LANES(LANES),
    .T_MAX(T_MAX),
    .N_MAX(N_MAX),
    .ERASURE_EN(ERASURE_EN),
    .DETECT_EN(DETECT_EN),
    .DATA_W(DATA_W),
    .CODE_W(CODE_W),
    .N_W(N_W),
    .T_W(T_W),
    .F_W(F_W),
    .L_W(L_W),
    .BITCNT_W(BITCNT_W),
    .CD_N(CD_N),
    .CD_T(CD_T),
    .CD_DET(CD_DET),
    .LATENCY(LATENCY),
    .D_BYPASS(D_BYPASS)
) u_rx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rx_in_valid(rx_in_valid),
    .rx_in_soc(rx_in_soc),
    .rx_in_data(rx_in_data),
    .rx_in_erase(rx_in_erase),
    .reg_rx_pend_valid(reg_rx_pend_valid),
    .reg_rx_pend_code(reg_rx_pend_code),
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
