// Proof harness for the receive path at the formal size
module acf_formal_rx #(
    parameter integer SYM_W = 4,
    parameter integer LANES = 4,
    parameter integer T_MAX = 2,
    parameter integer N_MAX = 15,
    parameter integer FIELD_POLY = 'h13,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1,
    parameter integer CHECK_DATA = 1,
    parameter integer INPUT_CYCLES = 0
) (
    clk,
    rx_in_valid,
    rx_in_soc,
    rx_in_data,
    rx_in_erase,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    tag_pick
);

  `include "acf_defs.vh"

  localparam integer COUNT_W = 8;
  localparam integer AGE_W = 8;
  localparam integer AGE_MAX = (1 << AGE_W) - 1;
  localparam integer F_SAT = NSYN + 1;
  localparam integer STATUS_LAG = 2;

  input logic clk;
  input logic rx_in_valid;
  input logic rx_in_soc;
  input logic [DATA_W-1:0] rx_in_data;
  input logic [LANES-1:0] rx_in_erase;
  input logic reg_rx_pend_valid;
  input logic [CODE_W-1:0] reg_rx_pend_code;
  input logic tag_pick;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Receive path
  logic rx_out_valid;
  logic rx_out_soc;
  logic [DATA_W-1:0] rx_out_data;
  logic rx_out_poison;
  logic rx_sts_valid;
  logic rx_sts_uncorr;
  logic rx_sts_detect;
  logic rx_sts_cut;
  logic [L_W-1:0] rx_sts_symbols;
  logic [BITCNT_W-1:0] rx_sts_bits;
  logic [F_W-1:0] rx_sts_erasures;

  acf_rx #(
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
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(rx_in_data),
      .rx_in_erase(rx_in_erase),
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(),
      .ing_code_active(),
      .ing_ts_now(),
      .ing_stray_s1(),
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

  // Legal pending codes only. The register block rejects every other code,
  // so the receive path never sees one. Any legal code may be pending in any
  // cycle, which covers every order of writes and SOCs.
  logic [N_W-1:0] pend_n;
  logic [T_W-1:0] pend_t;
  logic [T_W-1:0] pend_lim;

  assign pend_n = reg_rx_pend_code[CD_N+:N_W];
  assign pend_t = reg_rx_pend_code[CD_T+:T_W];
  assign pend_lim = reg_rx_pend_code[CD_LIM+:T_W];

  always @* begin
    if (reg_rx_pend_valid) begin
      assume (pend_t >= 1 && pend_t <= T_MAX);
      assume (pend_n <= N_MAX && pend_n > LANES * pend_t);
      assume (pend_lim <= pend_t);
      assume (DETECT_EN != 0 || !reg_rx_pend_code[CD_DET]);
    end
  end

  // Bounded runs may stop the input after INPUT_CYCLES cycles, so that the
  // words already in flight can be followed to their status
  logic [AGE_W-1:0] cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= '0;
    else if (cycles != AGE_MAX) cycles <= cycles + 1'b1;
  end

  always @* begin
    if (INPUT_CYCLES != 0 && cycles >= INPUT_CYCLES) assume (!rx_in_valid);
  end

  // Field arithmetic of our own, for the codeword check
  function automatic logic [SYM_W-1:0] mul(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] acc = '0;
    logic [SYM_W-1:0] shifted = a;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) acc = acc ^ shifted;
      shifted = shifted[SYM_W-1] ? (shifted << 1) ^ SYM_W'(FIELD_POLY) : shifted << 1;
    end
    return acc;
  endfunction

  function automatic logic [SYM_W-1:0] alpha_pow(input int e);
    logic [SYM_W-1:0] acc = 1;
    for (int i = 0; i < e % GF_ORDER; i++) acc = mul(acc, SYM_W'(2));
    return acc;
  endfunction

  // Port framing, modelled from the interface specification
  logic [CODE_W-1:0] act_code;
  logic in_open;
  logic [BEAT_W-1:0] in_count;
  logic [N_W-1:0] in_n;
  logic [T_W-1:0] in_t;
  logic [T_W-1:0] in_lim;
  logic in_detect;
  logic [F_W-1:0] in_f;
  logic [BEAT_W-1:0] last_k;
  logic [COUNT_W-1:0] in_socs;
  logic in_seen;

  logic in_soc;
  logic in_cont;
  logic in_accept;
  logic in_cut;
  logic [CODE_W-1:0] soc_code;
  logic [N_W-1:0] cur_n;
  logic [T_W-1:0] cur_t;
  logic [T_W-1:0] cur_lim;
  logic cur_detect;
  logic [BEAT_W-1:0] cur_beats;
  logic [BEAT_W-1:0] beat_index;
  logic beat_last;
  logic [LANES-1:0] beat_keep;
  logic [LANES-1:0] beat_erase;
  logic [F_W+LANES-1:0] beat_f;
  logic [F_W-1:0] word_f;

  assign soc_code = reg_rx_pend_valid ? reg_rx_pend_code : act_code;
  assign in_soc = rx_in_valid && rx_in_soc;
  assign in_cont = rx_in_valid && !rx_in_soc && in_open;
  assign in_accept = in_soc || in_cont;
  assign in_cut = in_soc && in_open;
  assign cur_n = in_soc ? soc_code[CD_N+:N_W] : in_n;
  assign cur_t = in_soc ? soc_code[CD_T+:T_W] : in_t;
  assign cur_lim = in_soc ? soc_code[CD_LIM+:T_W] : in_lim;
  assign cur_detect = in_soc ? (DETECT_EN != 0) && soc_code[CD_DET] : in_detect;
  assign cur_beats = BEAT_W'((cur_n + LANES - 1) / LANES);
  assign beat_index = in_soc ? '0 : in_count;
  assign beat_last = in_accept && beat_index + 1'b1 == cur_beats;

  always @* begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_keep[lane] = !beat_last || LANES * beat_index + lane < cur_n;
    end
    beat_erase = (ERASURE_EN != 0) ? rx_in_erase & beat_keep : '0;
    beat_f = (in_soc ? '0 : in_f) + $countones(beat_erase);
    word_f = (beat_f > F_SAT) ? F_W'(F_SAT) : F_W'(beat_f);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_code <= '0;
      act_code[CD_N+:N_W] <= N_MAX;
      act_code[CD_T+:T_W] <= T_MAX;
      act_code[CD_LIM+:T_W] <= T_MAX;
      in_open <= 1'b0;
      in_count <= '0;
      in_n <= '0;
      in_t <= '0;
      in_lim <= '0;
      in_detect <= 1'b0;
      in_f <= '0;
      last_k <= '0;
      in_socs <= '0;
      in_seen <= 1'b0;
    end else begin
      if (in_soc && reg_rx_pend_valid) act_code <= reg_rx_pend_code;
      if (in_soc) in_socs <= in_socs + 1'b1;
      if (in_soc) in_seen <= 1'b1;
      if (beat_last) last_k <= cur_beats;
      if (in_accept) begin
        in_open <= !beat_last;
        in_count <= beat_index + 1'b1;
        in_n <= cur_n;
        in_t <= cur_t;
        in_lim <= cur_lim;
        in_detect <= cur_detect;
        in_f <= word_f;
      end
    end
  end

  // Output side counts. Output beats and statuses are matched to input words
  // by counting SOCs, so a lost, extra or reordered word shows up as a wrong
  // beat, field or cycle for some followed word.
  logic [COUNT_W-1:0] out_words;
  logic [BEAT_W-1:0] out_count;
  logic [COUNT_W-1:0] sts_words;
  logic out_last_valid;
  logic out_any;
  logic [COUNT_W-1:0] out_word;
  logic [BEAT_W-1:0] out_index;

  assign out_word = rx_out_soc ? out_words : out_words - 1'b1;
  assign out_index = rx_out_soc ? '0 : out_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_words <= '0;
      out_count <= '0;
      sts_words <= '0;
      out_last_valid <= 1'b0;
      out_any <= 1'b0;
    end else begin
      out_last_valid <= rx_out_valid;
      if (rx_out_valid) out_any <= 1'b1;
      if (rx_out_valid) begin
        out_words <= out_words + rx_out_soc;
        out_count <= out_index + 1'b1;
      end
      if (rx_sts_valid) sts_words <= sts_words + 1'b1;
    end
  end

  // The followed word: any SOC while none is followed
  logic tag_soc;
  logic tag_started;
  logic tag_done;
  logic tag_cut;
  logic tag_detect;
  logic tag_iter;
  logic [COUNT_W-1:0] tag_word;
  logic [N_W-1:0] tag_n;
  logic [T_W-1:0] tag_t;
  logic [T_W-1:0] tag_lim;
  logic [F_W-1:0] tag_f;
  logic [BEAT_W-1:0] tag_k;
  logic [BEAT_W-1:0] tag_recv;
  logic [BEAT_W-1:0] tag_prev_k;
  logic tag_first;
  logic [AGE_W-1:0] tag_since_v;
  logic [AGE_W-1:0] tag_since_cut;
  logic [AGE_W-1:0] tag_age[0:B_MAX-1];
  logic [DATA_W-1:0] tag_data[0:B_MAX-1];
  logic [LANES-1:0] tag_erase[0:B_MAX-1];
  logic tag_open;
  logic tag_beat;

  assign tag_soc = in_soc && tag_pick && !tag_started;
  assign tag_open = tag_started && !tag_done;
  assign tag_beat = tag_soc || in_cont && tag_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_started <= 1'b0;
      tag_done <= 1'b0;
      tag_cut <= 1'b0;
      tag_detect <= 1'b0;
      tag_iter <= 1'b0;
      tag_word <= '0;
      tag_n <= '0;
      tag_t <= '0;
      tag_lim <= '0;
      tag_f <= '0;
      tag_k <= '0;
      tag_recv <= '0;
      tag_prev_k <= '0;
      tag_first <= 1'b0;
      tag_since_v <= '0;
      tag_since_cut <= '0;
      for (int beat = 0; beat < B_MAX; beat++) tag_age[beat] <= '0;
    end else begin
      for (int beat = 0; beat < B_MAX; beat++) begin
        if (tag_age[beat] != AGE_MAX) tag_age[beat] <= tag_age[beat] + 1'b1;
      end
      if (tag_since_v != AGE_MAX) tag_since_v <= tag_since_v + 1'b1;
      if (tag_since_cut != AGE_MAX) tag_since_cut <= tag_since_cut + 1'b1;
      if (in_cut && tag_open) begin
        tag_done <= 1'b1;
        tag_cut <= 1'b1;
        tag_k <= in_count;
        tag_since_v <= AGE_W'(in_count) + 1'b1;
        tag_since_cut <= 1;
      end else if (tag_beat) begin
        tag_started <= 1'b1;
        tag_recv <= beat_index + 1'b1;
        tag_f <= word_f;
        tag_age[beat_index] <= 1;
        if (tag_soc) begin
          tag_word <= in_socs;
          tag_prev_k <= in_open ? in_count : last_k;
          tag_first <= !in_seen;
          tag_detect <= cur_detect;
          tag_n <= cur_n;
          tag_t <= cur_t;
          tag_lim <= cur_lim;
        end
        if (beat_last) begin
          tag_done <= 1'b1;
          tag_iter <= !cur_detect && word_f <= 2 * cur_t;
          tag_k <= cur_beats;
          tag_since_v <= AGE_W'(cur_beats);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tag_beat) begin
      tag_data[beat_index] <= rx_in_data;
      tag_erase[beat_index] <= beat_erase;
    end
  end

  // The followed word at the output
  logic out_tag;
  logic sts_tag;
  logic [BEAT_W-1:0] tag_out_count;
  logic [BEAT_W-1:0] tag_out_next;
  logic tag_out_all;
  logic tag_out_all_now;
  logic tag_sts_seen;
  logic tag_prev_sts;
  logic tag_prev_out;
  logic tag_poison;
  logic tag_pass;
  logic [AGE_W-1:0] head_age;

  // Counts wrap, so the followed word is let go after its status
  assign out_tag = rx_out_valid && tag_started && !tag_sts_seen && out_word == tag_word;
  assign sts_tag = rx_sts_valid && tag_started && !tag_sts_seen && sts_words == tag_word;
  assign tag_out_next = tag_out_count + out_tag;
  assign tag_out_all_now = tag_done && tag_out_next == tag_k;
  assign tag_pass = tag_done && (tag_cut || !tag_iter);
  assign head_age = tag_age[tag_out_count];

  // Statuses and beats of the earlier words, up to the cycle before
  assign tag_prev_sts = sts_words == tag_word;
  assign tag_prev_out = tag_first || out_words == tag_word && out_count == tag_prev_k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_out_count <= '0;
      tag_out_all <= 1'b0;
      tag_sts_seen <= 1'b0;
      tag_poison <= 1'b0;
    end else begin
      if (out_tag) begin
        tag_out_count <= tag_out_next;
        if (out_index == '0) tag_poison <= rx_out_poison;
      end
      if (tag_out_all_now && !tag_out_all) begin
        tag_out_all <= 1'b1;
      end
      if (sts_tag) tag_sts_seen <= 1'b1;
    end
  end

  // Words, beats and statuses only for words that came in
  always @* begin
    if (rst_n) begin
      assert (!rx_out_valid || rx_out_soc || out_any);
      assert (!(rx_out_valid && rx_out_soc) || out_words != in_socs);
      assert (!rx_sts_valid || sts_words != in_socs);
    end
  end

  // The followed word leaves once, whole and in its place
  always @* begin
    if (rst_n) begin
      assert (!out_tag || out_index == tag_out_count);
      assert (!out_tag || out_index < tag_recv);
      assert (!(out_tag && !tag_detect) || tag_done);
      assert (!(rx_out_valid && rx_out_soc && out_words == tag_word + 1'b1 && tag_started && !tag_sts_seen) ||
          tag_out_all);
      assert (!sts_tag || tag_out_all_now);
    end
  end

  // Correct mode: beat b at V + LATENCY + b with no gap, status 2 cycles later
  always @* begin
    if (rst_n && tag_started && !tag_detect && !tag_sts_seen) begin
      assert (!out_tag || tag_since_v == LATENCY + out_index);
      assert (!(tag_done && tag_since_v >= LATENCY && tag_since_v < LATENCY + tag_k) || out_tag);
      assert (!sts_tag || tag_since_v == LATENCY + tag_k + 1);
      assert (!(tag_done && tag_since_v == LATENCY + tag_k + 1) || sts_tag);
    end
  end

  // Detect-only mode: beat b at max(a_b + D_BYPASS, o_prev + 1)
  always @* begin
    if (rst_n && tag_started && tag_detect && !tag_sts_seen) begin
      assert (!out_tag || head_age >= D_BYPASS);
      assert (!out_tag || head_age == D_BYPASS || out_last_valid);
      assert (!(tag_out_count < tag_recv && head_age >= D_BYPASS &&
          (tag_out_count != '0 || tag_prev_out)) || out_tag);
    end
  end

  // Detect-only status, by max(l, s_prev + 1), or max(c + D_BYPASS, l,
  // s_prev + 1) for a word cut by an SOC in cycle c
  always @* begin
    if (rst_n && tag_started && tag_detect && !tag_sts_seen) begin
      assert (!(tag_out_all_now && tag_prev_sts && (!tag_cut || tag_since_cut >= D_BYPASS)) || sts_tag);
    end
  end

  // Status kind
  always @* begin
    if (rst_n) begin
      assert (!sts_tag || rx_sts_cut == tag_cut && rx_sts_detect == tag_detect);
    end
  end

  // Data: passed words leave bit-exact, and a correct-mode word is either
  // poisoned and bit-exact on every beat or leaves as a codeword within the
  // radius of what came in
  generate
    if (CHECK_DATA != 0) begin : g_data
      logic [SYM_W-1:0] in_syn[0:NSYN-1];
      logic [SYM_W-1:0] out_syn[0:NSYN-1];
      logic [SYM_W-1:0] in_syn_next[0:NSYN-1];
      logic [SYM_W-1:0] out_syn_next[0:NSYN-1];
      logic [DATA_W-1:0] in_beat;
      logic [LANES-1:0] out_keep;
      logic [LANES-1:0] changed;
      logic [L_W+LANES-1:0] symbols;
      logic [BITCNT_W+DATA_W-1:0] bits;
      logic [L_W+LANES-1:0] changed_kept;
      logic [L_W+LANES-1:0] symbols_next;
      logic [BITCNT_W+DATA_W-1:0] bits_next;
      logic [L_W+LANES-1:0] changed_kept_next;
      logic in_zero;
      logic out_zero;
      logic status_in_zero;

      assign in_beat = tag_data[out_index];

      always @* begin
        for (int lane = 0; lane < LANES; lane++) begin
          out_keep[lane] = LANES * out_index + lane < tag_n;
          changed[lane] = rx_out_data[lane*SYM_W+:SYM_W] != in_beat[lane*SYM_W+:SYM_W];
        end
        symbols_next = (out_index == '0 ? '0 : symbols) + $countones(changed);
        bits_next = (out_index == '0 ? '0 : bits) + $countones(rx_out_data ^ in_beat);
        changed_kept_next = (out_index == '0 ? '0 : changed_kept) +
            $countones(changed & ~tag_erase[out_index]);
        for (int j = 0; j < NSYN; j++) begin
          in_syn_next[j] = out_index == '0 ? '0 : in_syn[j];
          out_syn_next[j] = out_index == '0 ? '0 : out_syn[j];
          for (int lane = 0; lane < LANES; lane++) begin
            if (out_keep[lane]) begin
              in_syn_next[j] = mul(in_syn_next[j], alpha_pow(FCR + j)) ^ in_beat[lane*SYM_W+:SYM_W];
              out_syn_next[j] = mul(out_syn_next[j], alpha_pow(FCR + j)) ^ rx_out_data[lane*SYM_W+:SYM_W];
            end
          end
        end
        in_zero = 1'b1;
        out_zero = 1'b1;
        for (int j = 0; j < NSYN; j++) begin
          if (j < 2 * tag_t && in_syn_next[j] != '0) in_zero = 1'b0;
          if (j < 2 * tag_t && out_syn_next[j] != '0) out_zero = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (out_tag) begin
          in_syn <= in_syn_next;
          out_syn <= out_syn_next;
          symbols <= symbols_next;
          bits <= bits_next;
          changed_kept <= changed_kept_next;
        end
      end

      // Facts about the whole word, kept from its last output beat
      logic word_in_zero;
      logic [L_W+LANES-1:0] word_symbols;
      logic [BITCNT_W+DATA_W-1:0] word_bits;

      always @(posedge clk) begin
        if (out_tag && tag_out_all_now) begin
          word_in_zero <= in_zero;
          word_symbols <= symbols_next;
          word_bits <= bits_next;
        end
      end

      assign status_in_zero = (out_tag && tag_out_all_now) ? in_zero : word_in_zero;

      always @* begin
        if (rst_n) begin
          assert (!(out_tag && (tag_detect || tag_pass || rx_out_poison)) || rx_out_data == in_beat);
          assert (!(out_tag && (tag_detect || tag_pass)) || rx_out_poison == !tag_detect);
          assert (!(out_tag && out_index != '0) || rx_out_poison == tag_poison);
          assert (!(out_tag && !rx_out_poison) || (rx_out_data & ~out_keep_mask(out_keep)) ==
              (in_beat & ~out_keep_mask(out_keep)));
          assert (!sts_tag || rx_sts_erasures == tag_f);
          assert (!(sts_tag && tag_pass && !tag_detect) || rx_sts_uncorr && rx_sts_symbols == '0 && rx_sts_bits == '0);
          assert (!(sts_tag && !tag_detect) || rx_sts_uncorr == tag_poison);
          assert (!(sts_tag && !tag_detect && !tag_poison) ||
              rx_sts_symbols == word_symbols && rx_sts_bits == word_bits);
        end
      end

      // The algebra: a corrected word is a codeword within the radius, and a
      // detect-only verdict matches the syndromes. These take the solver
      // through the whole decoder, so they are a task of their own.
      always @* begin
        if (rst_n && CHECK_DATA > 1) begin
          assert (!(out_tag && tag_out_all_now && !tag_detect && !rx_out_poison) ||
              out_zero && 2 * changed_kept_next + tag_f <= 2 * tag_lim);
          assert (!(sts_tag && tag_detect) || rx_sts_uncorr == (tag_cut || !status_in_zero));
        end
      end

      function automatic logic [DATA_W-1:0] out_keep_mask(input logic [LANES-1:0] keep);
        for (int lane = 0; lane < LANES; lane++) out_keep_mask[lane*SYM_W+:SYM_W] = {SYM_W{keep[lane]}};
      endfunction
    end
  endgenerate

endmodule
