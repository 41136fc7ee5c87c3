// Port-level assertions bound into every acf_rx instance
module acf_rx_chk #(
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
    rx_out_valid,
    rx_out_soc,
    rx_out_data,
    rx_out_poison,
    rx_sts_valid,
    rx_sts_uncorr,
    rx_sts_detect,
    rx_sts_cut,
    rx_sts_symbols,
    rx_sts_bits,
    rx_sts_erasures
);

  `include "acf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_in_valid;
  input logic rx_in_soc;
  input logic [DATA_W-1:0] rx_in_data;
  input logic [LANES-1:0] rx_in_erase;
  input logic reg_rx_pend_valid;
  input logic [CODE_W-1:0] reg_rx_pend_code;
  input logic rx_out_valid;
  input logic rx_out_soc;
  input logic [DATA_W-1:0] rx_out_data;
  input logic rx_out_poison;
  input logic rx_sts_valid;
  input logic rx_sts_uncorr;
  input logic rx_sts_detect;
  input logic rx_sts_cut;
  input logic [L_W-1:0] rx_sts_symbols;
  input logic [BITCNT_W-1:0] rx_sts_bits;
  input logic [F_W-1:0] rx_sts_erasures;

  localparam int RECORDS = 256;
  localparam int F_SAT = NSYN + 1;
  localparam int STATUS_LAG = 2;

  // Field tables of our own, for the codeword check
  int field_exp[2*GF_ORDER];
  int field_log[1<<SYM_W];

  initial begin
    int value;
    value = 1;
    for (int i = 0; i < 2 * GF_ORDER; i++) begin
      field_exp[i] = value;
      if (i < GF_ORDER) field_log[value] = i;
      value = value << 1;
      if (value >> SYM_W != 0) value = value ^ FIELD_POLY;
    end
  end

  // Adds one beat to the syndromes S_j = sum of r_p alpha^((FCR+j)(n-1-p)),
  // summing in the log domain so that a symbol costs one table read per j
  function automatic void add_beat(ref int syndrome[NSYN], input logic [DATA_W-1:0] data, input int beat,
                                   input int n, input int t);
    for (int lane = 0; lane < LANES && LANES * beat + lane < n; lane++) begin
      int value = int'(data[lane*SYM_W+:SYM_W]);
      if (value != 0) begin
        int degree = (n - 1 - LANES * beat - lane) % GF_ORDER;
        int exponent = (field_log[value] + FCR * degree) % GF_ORDER;
        for (int j = 0; j < 2 * t; j++) begin
          syndrome[j] ^= field_exp[exponent];
          exponent += degree;
          if (exponent >= GF_ORDER) exponent -= GF_ORDER;
        end
      end
    end
  endfunction

  // Port framing, as the interface specification defines it
  int unsigned now;
  logic [CODE_W-1:0] act_code;
  logic in_open;
  int unsigned in_count;
  int unsigned in_n;
  int unsigned in_t;
  int unsigned in_lim;
  logic in_detect;
  int unsigned in_f;
  int unsigned in_socs;
  int unsigned in_ended;

  logic in_soc;
  logic in_cont;
  logic in_accept;
  logic in_cut;
  logic [CODE_W-1:0] soc_code;
  int unsigned cur_n;
  int unsigned cur_t;
  int unsigned cur_lim;
  logic cur_detect;
  int unsigned cur_beats;
  int unsigned beat_index;
  logic beat_last;
  logic [LANES-1:0] beat_erase;
  int unsigned word_f;

  assign soc_code = reg_rx_pend_valid ? reg_rx_pend_code : act_code;
  assign in_soc = rx_in_valid && rx_in_soc;
  assign in_cont = rx_in_valid && !rx_in_soc && in_open;
  assign in_accept = in_soc || in_cont;
  assign in_cut = in_soc && in_open;
  assign cur_n = in_soc ? int'(soc_code[CD_N+:N_W]) : in_n;
  assign cur_t = in_soc ? int'(soc_code[CD_T+:T_W]) : in_t;
  assign cur_lim = in_soc ? int'(soc_code[CD_LIM+:T_W]) : in_lim;
  assign cur_detect = in_soc ? DETECT_EN != 0 && soc_code[CD_DET] : in_detect;
  assign cur_beats = (cur_n + LANES - 1) / LANES;
  assign beat_index = in_soc ? 0 : in_count;
  assign beat_last = in_accept && beat_index + 1 == cur_beats;

  always_comb begin
    word_f = in_soc ? 0 : in_f;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_erase[lane] = ERASURE_EN != 0 && rx_in_erase[lane] && (!beat_last || LANES * beat_index + lane < cur_n);
      if (beat_erase[lane]) word_f++;
    end
    if (word_f > F_SAT) word_f = F_SAT;
  end

  // Words by SOC order
  logic rec_done[RECORDS];
  logic rec_cut[RECORDS];
  logic rec_detect[RECORDS];
  logic rec_iter[RECORDS];
  int unsigned rec_n[RECORDS];
  int unsigned rec_t[RECORDS];
  int unsigned rec_lim[RECORDS];
  int unsigned rec_f[RECORDS];
  int unsigned rec_k[RECORDS];
  int unsigned rec_recv[RECORDS];
  int unsigned rec_start[RECORDS];
  int unsigned rec_cut_at[RECORDS];
  int unsigned rec_arrival[RECORDS][B_MAX];
  logic [DATA_W-1:0] rec_data[RECORDS][B_MAX];
  logic [LANES-1:0] rec_erase[RECORDS][B_MAX];
  int unsigned open_word;

  assign open_word = (in_socs - 1) % RECORDS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      act_code <= '0;
      act_code[CD_N+:N_W] <= N_W'(N_MAX);
      act_code[CD_T+:T_W] <= T_W'(T_MAX);
      act_code[CD_LIM+:T_W] <= T_W'(T_MAX);
      in_open <= 1'b0;
      in_count <= 0;
      in_n <= 0;
      in_t <= 0;
      in_lim <= 0;
      in_detect <= 1'b0;
      in_f <= 0;
      in_socs <= 0;
      in_ended <= 0;
    end else begin
      now <= now + 1;
      if (in_soc && reg_rx_pend_valid) act_code <= reg_rx_pend_code;
      if (in_cut) begin
        rec_done[open_word] <= 1'b1;
        rec_cut[open_word] <= 1'b1;
        rec_k[open_word] <= in_count;
        rec_start[open_word] <= now - in_count;
        rec_cut_at[open_word] <= now;
      end
      if (in_accept) begin
        automatic int unsigned word = in_soc ? in_socs % RECORDS : open_word;
        if (in_soc) begin
          rec_done[word] <= 1'b0;
          rec_cut[word] <= 1'b0;
          rec_iter[word] <= 1'b0;
          rec_detect[word] <= cur_detect;
          rec_n[word] <= cur_n;
          rec_t[word] <= cur_t;
          rec_lim[word] <= cur_lim;
        end
        rec_recv[word] <= beat_index + 1;
        rec_f[word] <= word_f;
        rec_arrival[word][beat_index] <= now;
        rec_data[word][beat_index] <= rx_in_data;
        rec_erase[word][beat_index] <= beat_erase;
        if (beat_last) begin
          rec_done[word] <= 1'b1;
          rec_iter[word] <= !cur_detect && word_f <= 2 * cur_t;
          rec_k[word] <= cur_beats;
          rec_start[word] <= now + 1 - cur_beats;
        end
        in_open <= !beat_last;
        in_count <= beat_index + 1;
        in_n <= cur_n;
        in_t <= cur_t;
        in_lim <= cur_lim;
        in_detect <= cur_detect;
        in_f <= word_f;
      end
      if (in_soc) in_socs <= in_socs + 1;
      in_ended <= in_ended + int'(in_cut) + int'(beat_last);
    end
  end

  // Output side. The next beat and the next status expected are followed in
  // word order, so every check below names one word.
  int unsigned out_word;
  int unsigned out_beat;
  int unsigned sts_word;
  logic out_last_valid;
  logic word_poison[RECORDS];
  int unsigned word_symbols[RECORDS];
  int unsigned word_bits[RECORDS];
  int unsigned word_kept_changes[RECORDS];
  logic word_in_zero[RECORDS];
  int unsigned checks = 0;
  int unsigned failures = 0;

  int unsigned out_at;
  int unsigned sts_at;
  logic out_started;
  logic out_detect;
  logic out_pass;
  logic out_all_now;
  logic sts_all_out;
  logic [DATA_W-1:0] in_beat;

  assign out_at = out_word % RECORDS;
  assign sts_at = sts_word % RECORDS;
  assign out_started = out_word < in_socs;
  assign out_detect = rec_detect[out_at];
  assign out_pass = rec_detect[out_at] || rec_done[out_at] && (rec_cut[out_at] || !rec_iter[out_at]);
  assign out_all_now = rec_done[out_at] && out_beat + 1 == rec_k[out_at];
  assign in_beat = rec_data[out_at][out_beat%B_MAX];

  // A detect-only word can be cut after its last beat left, so the word at
  // the output may be complete without a beat in this cycle
  logic out_complete;

  assign out_complete = out_started && rec_done[out_at] && out_beat == rec_k[out_at];

  // Words whose beats have all left, up to and including this cycle
  assign sts_all_out = sts_word < out_word ||
      sts_word == out_word && (rx_out_valid && out_all_now || out_complete);

  // Codeword check of the word at the output. The output syndromes and
  // counts are updated once per beat in the clocked block below, because a
  // combinational version would be re-run on every record write and slowed
  // full-size tests by a quarter.
  logic [DATA_W-1:0] out_keep;
  logic beat_in_zero;
  int word_syn[NSYN];
  logic codeword_due;
  logic codeword_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_keep[lane*SYM_W+:SYM_W] = {SYM_W{LANES * out_beat + lane < rec_n[out_at]}};
    end
  end

  // Input syndromes of a detect-only word, for its status in this same cycle
  always_comb begin
    beat_in_zero = 1'b1;
    if (rx_out_valid && out_detect) begin
      int syndrome[NSYN];
      for (int j = 0; j < NSYN; j++) syndrome[j] = out_beat == 0 ? 0 : word_syn[j];
      add_beat(syndrome, in_beat, out_beat, rec_n[out_at], rec_t[out_at]);
      for (int j = 0; j < 2 * rec_t[out_at]; j++) begin
        if (syndrome[j] != 0) beat_in_zero = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word <= 0;
      out_beat <= 0;
      sts_word <= 0;
      out_last_valid <= 1'b0;
      codeword_due <= 1'b0;
      codeword_ok <= 1'b0;
    end else begin
      out_last_valid <= rx_out_valid;
      codeword_due <= 1'b0;
      if (rx_out_valid) begin
        automatic int unsigned changes = 0;
        automatic int unsigned kept_changes = 0;
        automatic int unsigned bits = $countones(rx_out_data ^ in_beat);
        automatic logic out_zero = 1'b1;

        for (int lane = 0; lane < LANES; lane++) begin
          if (rx_out_data[lane*SYM_W+:SYM_W] != in_beat[lane*SYM_W+:SYM_W]) begin
            changes++;
            if (!rec_erase[out_at][out_beat%B_MAX][lane]) kept_changes++;
          end
        end
        if (out_beat != 0) begin
          changes += word_symbols[out_at];
          bits += word_bits[out_at];
          kept_changes += word_kept_changes[out_at];
        end
        word_symbols[out_at] <= changes;
        word_bits[out_at] <= bits;
        word_kept_changes[out_at] <= kept_changes;

        // Syndromes of the input for a detect-only word, of the output for a
        // word that leaves unpoisoned
        if (out_detect || !rx_out_poison) begin
          automatic int syndrome[NSYN];
          for (int j = 0; j < NSYN; j++) syndrome[j] = out_beat == 0 ? 0 : word_syn[j];
          add_beat(syndrome, out_detect ? in_beat : rx_out_data, out_beat, rec_n[out_at], rec_t[out_at]);
          for (int j = 0; j < 2 * rec_t[out_at]; j++) begin
            if (syndrome[j] != 0) out_zero = 1'b0;
          end
          word_syn <= syndrome;
        end

        if (out_beat == 0) word_poison[out_at] <= rx_out_poison;
        word_in_zero[out_at] <= beat_in_zero;
        if (out_all_now) begin
          out_word <= out_word + 1;
          out_beat <= 0;
          codeword_due <= !out_detect && !rx_out_poison;
          codeword_ok <= out_zero && 2 * kept_changes + rec_f[out_at] <= 2 * rec_lim[out_at];
        end else begin
          out_beat <= out_beat + 1;
        end
      end
      if (out_complete) begin
        out_word <= out_word + 1;
        out_beat <= 0;
      end
      if (rx_sts_valid) begin
        sts_word <= sts_word + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_sts_valid) checks <= checks + 1;
  end

  function automatic void report_failure(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // Beats and statuses in word order, each once, and only for words that came in
  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid |-> out_started && out_beat < rec_recv[out_at] && rx_out_soc == (out_beat == 0))
  else report_failure("a_beat_in_order");
  a_correct_ended :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_valid && !out_detect |-> rec_done[out_at])
  else report_failure("a_correct_ended");
  a_status_after_word :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sts_valid |-> sts_word < in_ended && sts_all_out)
  else report_failure("a_status_after_word");
  a_status_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid |-> rx_sts_cut == rec_cut[sts_at] && rx_sts_detect == rec_detect[sts_at])
  else report_failure("a_status_kind");

  // Correct mode: beat b at V + LATENCY + b with no gap, status 2 cycles after the last
  a_correct_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && !out_detect |-> now == rec_start[out_at] + LATENCY + out_beat)
  else report_failure("a_correct_time");
  a_correct_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_started && !out_detect && rec_done[out_at] && now == rec_start[out_at] + LATENCY + out_beat |->
      rx_out_valid)
  else report_failure("a_correct_due");
  a_correct_status_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid && !rec_detect[sts_at] |-> now == rec_start[sts_at] + LATENCY + rec_k[sts_at] + STATUS_LAG - 1)
  else report_failure("a_correct_status_time");
  a_correct_status_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_word < in_socs && !rec_detect[sts_at] && rec_done[sts_at] &&
      now == rec_start[sts_at] + LATENCY + rec_k[sts_at] + STATUS_LAG - 1 |-> rx_sts_valid)
  else report_failure("a_correct_status_due");

  // Detect-only mode: beat b at max(a_b + D_BYPASS, o_prev + 1)
  a_detect_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && out_detect |-> now >= rec_arrival[out_at][out_beat%B_MAX] + D_BYPASS &&
      (now == rec_arrival[out_at][out_beat%B_MAX] + D_BYPASS || out_last_valid))
  else report_failure("a_detect_time");
  a_detect_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_started && out_detect && out_beat < rec_recv[out_at] &&
      now >= rec_arrival[out_at][out_beat%B_MAX] + D_BYPASS |-> rx_out_valid)
  else report_failure("a_detect_due");

  // Detect-only status, by max(l, s_prev + 1), or max(c + D_BYPASS, l,
  // s_prev + 1) for a word cut by an SOC in cycle c
  logic detect_status_due;

  always_comb begin
    detect_status_due = 1'b0;
    if (sts_word < in_ended && rec_detect[sts_at] && sts_all_out) begin
      detect_status_due = !rec_cut[sts_at] || now >= rec_cut_at[sts_at] + D_BYPASS;
    end
  end

  a_detect_status_due :
  assert property (@(posedge clk) disable iff (!rst_n) detect_status_due |-> rx_sts_valid)
  else report_failure("a_detect_status_due");

  // Passed words leave bit-exact. A correct-mode word is poisoned and
  // bit-exact on every beat, or leaves as a codeword within the radius.
  a_pass_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && (out_pass || rx_out_poison) |-> rx_out_data == in_beat)
  else report_failure("a_pass_data");
  a_pass_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && out_pass |-> rx_out_poison == !out_detect)
  else report_failure("a_pass_poison");
  a_poison_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && out_beat != 0 |-> rx_out_poison == word_poison[out_at])
  else report_failure("a_poison_whole");
  a_pad_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid |-> (rx_out_data & ~out_keep) == (in_beat & ~out_keep))
  else report_failure("a_pad_kept");
  a_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) codeword_due |-> codeword_ok)
  else report_failure("a_codeword");

  // Status fields
  a_status_erasures :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sts_valid |-> rx_sts_erasures == F_W'(rec_f[sts_at]))
  else report_failure("a_status_erasures");
  a_status_correct :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid && !rec_detect[sts_at] |-> rx_sts_uncorr == word_poison[sts_at] &&
      rx_sts_symbols == L_W'(word_symbols[sts_at]) && rx_sts_bits == BITCNT_W'(word_bits[sts_at]))
  else report_failure("a_status_correct");
  a_status_detect :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sts_valid && rec_detect[sts_at] |-> rx_sts_uncorr == (rec_cut[sts_at] ||
      !(sts_word < out_word ? word_in_zero[sts_at] : beat_in_zero)) && rx_sts_symbols == '0 && rx_sts_bits == '0)
  else report_failure("a_status_detect");

endmodule

bind acf_rx acf_rx_chk #(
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
) u_rx_chk (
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
