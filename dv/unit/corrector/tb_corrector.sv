// Unit testbench of the corrector, with upstream units emulated at their contract times
module tb_corrector #(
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
);

  `include "acf_defs.vh"

  localparam integer MAX_CYC = 1 << 16;
  localparam integer MAX_BEATS = 1 << 15;
  localparam integer MAX_WORDS = 1 << 12;
  localparam integer NONE = -1;
  localparam integer END_DELAY = SYN_DELAY - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [TS_W-1:0] ing_ts_now;
  logic ing_row_wr_s1;
  logic [ROW_W-1:0] ing_row_addr_s1;
  logic [DATA_W-1:0] ing_row_data_s1;
  logic ing_row_first_s1;
  logic ing_row_detect_s1;
  logic [TS_W-1:0] ing_row_ts_s1;
  logic syn_end_valid;
  logic [WD_W-1:0] syn_end_desc;
  logic syn_end_zero;
  logic chn_vrd_valid;
  logic [SEQ_W-1:0] chn_vrd_seq;
  logic chn_vrd_ok;
  logic fny_err_wr;
  logic [ROW_W-1:0] fny_err_row;
  logic [DATA_W-1:0] fny_err_data;
  logic cor_out_valid;
  logic cor_out_soc;
  logic [DATA_W-1:0] cor_out_data;
  logic cor_out_poison;
  logic cor_sts_valid;
  logic cor_sts_uncorr;
  logic cor_sts_detect;
  logic cor_sts_cut;
  logic [L_W-1:0] cor_sts_symbols;
  logic [BITCNT_W-1:0] cor_sts_bits;
  logic [F_W-1:0] cor_sts_erasures;

  always #5 clk = ~clk;

  acf_corrector #(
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
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_ts_now(ing_ts_now),
      .ing_row_wr_s1(ing_row_wr_s1),
      .ing_row_addr_s1(ing_row_addr_s1),
      .ing_row_data_s1(ing_row_data_s1),
      .ing_row_first_s1(ing_row_first_s1),
      .ing_row_detect_s1(ing_row_detect_s1),
      .ing_row_ts_s1(ing_row_ts_s1),
      .syn_end_valid(syn_end_valid),
      .syn_end_desc(syn_end_desc),
      .syn_end_zero(syn_end_zero),
      .chn_vrd_valid(chn_vrd_valid),
      .chn_vrd_seq(chn_vrd_seq),
      .chn_vrd_ok(chn_vrd_ok),
      .fny_err_wr(fny_err_wr),
      .fny_err_row(fny_err_row),
      .fny_err_data(fny_err_data),
      .cor_out_valid(cor_out_valid),
      .cor_out_soc(cor_out_soc),
      .cor_out_data(cor_out_data),
      .cor_out_poison(cor_out_poison),
      .cor_sts_valid(cor_sts_valid),
      .cor_sts_uncorr(cor_sts_uncorr),
      .cor_sts_detect(cor_sts_detect),
      .cor_sts_cut(cor_sts_cut),
      .cor_sts_symbols(cor_sts_symbols),
      .cor_sts_bits(cor_sts_bits),
      .cor_sts_erasures(cor_sts_erasures)
  );

  // Random source, identical in every simulator
  int unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd(int range);
    int unsigned limit;
    limit = range;
    return int'(rnd32() % limit);
  endfunction

  function automatic logic [DATA_W-1:0] rnd_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = rnd32();
    return value;
  endfunction

  // Words and beats of one phase
  int nwords;
  int nbeats;
  int ts_offset;
  int w_k[MAX_WORDS];
  int w_b[MAX_WORDS];
  int w_n[MAX_WORDS];
  int w_t[MAX_WORDS];
  int w_first[MAX_WORDS];
  int w_e[MAX_WORDS];
  int w_v[MAX_WORDS];
  int w_f[MAX_WORDS];
  bit w_detect[MAX_WORDS];
  bit w_cut[MAX_WORDS];
  bit w_iter[MAX_WORDS];
  bit w_zero[MAX_WORDS];
  bit w_ok[MAX_WORDS];
  int w_sts[MAX_WORDS];
  bit w_sts_free[MAX_WORDS];
  int w_symbols[MAX_WORDS];
  int w_bits[MAX_WORDS];

  int b_arrival[MAX_BEATS];
  int b_word[MAX_BEATS];
  int b_index[MAX_BEATS];
  int b_out[MAX_BEATS];
  bit b_has_err[MAX_BEATS];
  bit b_poison[MAX_BEATS];
  logic [DATA_W-1:0] b_data[MAX_BEATS];
  logic [DATA_W-1:0] b_err[MAX_BEATS];
  logic [DATA_W-1:0] b_expect[MAX_BEATS];

  int c_row[MAX_CYC];
  int c_rec[MAX_CYC];
  int c_vrd[MAX_CYC];
  int c_err[MAX_CYC];
  int last_cycle;
  int shown_word;

  // Scripted word sequence, used instead of the random choices when set
  bit scripted;
  bit sc_detect[MAX_WORDS];
  int sc_idle[MAX_WORDS];
  int sc_k[MAX_WORDS];
  int b_delay[MAX_BEATS];

  function automatic logic [TS_W-1:0] ts_of(int cycle);
    return TS_W'(cycle + ts_offset);
  endfunction

  function automatic logic [WD_W-1:0] pack_desc(int w);
    logic [WD_W-1:0] desc;
    desc = '0;
    desc[WD_SEQ+:SEQ_W] = SEQ_W'(w);
    desc[WD_VTS+:TS_W] = ts_of(w_v[w]);
    desc[WD_K+:BEAT_W] = BEAT_W'(w_k[w]);
    desc[WD_ROW+:ROW_W] = ROW_W'(w_first[w]);
    desc[WD_N+:N_W] = N_W'(w_n[w]);
    desc[WD_T+:T_W] = T_W'(w_t[w]);
    desc[WD_LIM+:T_W] = T_W'(w_t[w]);
    desc[WD_DET] = w_detect[w];
    desc[WD_B+:BEAT_W] = BEAT_W'(w_b[w]);
    desc[WD_PAD+:LANE_W] = LANE_W'(LANES * w_b[w] - w_n[w]);
    desc[WD_CUT] = w_cut[w];
    desc[WD_F+:F_W] = F_W'(w_f[w]);
    desc[WD_ITER] = w_iter[w];
    desc[WD_SLOT+:SLOT_W] = SLOT_W'(w);
    return desc;
  endfunction

  // Place an event in a free cycle of [lo, hi], at hi when the draw says so
  function automatic int place(ref int slots[MAX_CYC], input int lo, input int hi, input int item,
                               input bit at_deadline);
    int cycle;
    if (hi < lo) $fatal(1, "empty window %0d..%0d", lo, hi);
    cycle = at_deadline ? hi : lo + rnd(hi - lo + 1);
    for (int tries = 0; tries <= hi - lo; tries++) begin
      if (slots[cycle] == NONE) begin
        slots[cycle] = item;
        return cycle;
      end
      cycle = (cycle == lo) ? hi : cycle - 1;
    end
    $fatal(1, "no free cycle in %0d..%0d", lo, hi);
    return NONE;
  endfunction

  // Traffic of one phase
  task automatic generate_phase(int words, int detect_pct, int gap_pct, int cut_pct);
    int cycle;
    int segment;
    int seg_mode;
    int seg_idle;
    int err_budget;
    int prev_out;
    int lanes_used;
    int lane;
    int top_lane;
    int pad;
    int beat;
    logic [SYM_W-1:0] value;

    for (int c = 0; c < MAX_CYC; c++) begin
      c_row[c] = NONE;
      c_rec[c] = NONE;
      c_vrd[c] = NONE;
      c_err[c] = NONE;
    end
    ts_offset = rnd(256);
    nwords = words;
    nbeats = 0;
    cycle = rnd(2);
    segment = 0;
    seg_mode = 0;
    seg_idle = 0;

    for (int w = 0; w < words; w++) begin
      if (segment == 0) begin
        segment  = 1 + rnd(12);
        seg_mode = rnd(4);
        seg_idle = rnd(3);
      end
      segment--;

      // Idle cycles before the word
      if (w > 0) begin
        if (scripted) cycle += sc_idle[w];
        else if (w_cut[w-1]) cycle += (rnd(4) == 0) ? rnd(4) : 0;
        else if (seg_idle == 0) cycle += 0;
        else if (seg_idle == 1) cycle += (rnd(3) == 0) ? rnd(3) : 0;
        else cycle += (rnd(4) == 0) ? rnd(40) : rnd(2);
        if (w_cut[w-1]) begin
          w_e[w-1] = cycle - 1;
          w_v[w-1] = w_e[w-1] - w_k[w-1] + 1;
        end
      end

      // Code and mode
      w_t[w] = 1 + rnd(T_MAX);
      w_n[w] = LANES * w_t[w] + 1 + rnd(N_MAX - LANES * w_t[w]);
      w_b[w] = (w_n[w] + LANES - 1) / LANES;
      case (seg_mode)
        0: w_detect[w] = 1'b0;
        1: w_detect[w] = 1'b1;
        default: w_detect[w] = rnd(100) < detect_pct;
      endcase
      if (scripted) w_detect[w] = sc_detect[w];
      if (DETECT_EN == 0) w_detect[w] = 1'b0;
      w_cut[w] = (w < words - 1) && (rnd(100) < cut_pct);
      w_k[w] = w_cut[w] ? 1 + rnd(w_b[w] - 1) : w_b[w];
      if (scripted) begin
        w_cut[w] = (sc_k[w] != 0) && (sc_k[w] < w_b[w]);
        w_k[w]   = w_cut[w] ? sc_k[w] : w_b[w];
      end
      w_f[w] = (rnd(4) == 0) ? rnd(2 * T_MAX + 2) : 0;
      if (ERASURE_EN == 0) w_f[w] = 0;
      w_iter[w] = !w_detect[w] && !w_cut[w] && (w_f[w] <= 2 * w_t[w]);
      w_zero[w] = rnd(2) == 0;
      w_ok[w] = w_iter[w] && (rnd(5) != 0);
      w_first[w] = nbeats;

      // Beats, with gaps inside the word
      for (int b = 0; b < w_k[w]; b++) begin
        if (b > 0 && rnd(100) < gap_pct) cycle += 1 + rnd(3);
        b_arrival[nbeats] = cycle;
        b_word[nbeats] = w;
        b_index[nbeats] = b;
        b_data[nbeats] = rnd_data();
        b_err[nbeats] = '0;
        b_has_err[nbeats] = 1'b0;
        c_row[cycle+1] = nbeats;
        nbeats++;
        cycle++;
      end
      if (!w_cut[w]) begin
        w_e[w] = cycle - 1;
        w_v[w] = w_e[w] - w_k[w] + 1;
      end
    end

    // Records, verdicts and error rows at their contract times. A cut word ends
    // with the cutting SOC, in cycle E + 1.
    for (int w = 0; w < words; w++) begin
      int rec_cycle;
      int due;
      rec_cycle = w_e[w] + END_DELAY + (w_cut[w] ? 1 : 0);
      if (c_rec[rec_cycle] != NONE) $fatal(1, "two records in cycle %0d", rec_cycle);
      c_rec[rec_cycle] = w;
      due = w_v[w] + LATENCY;
      if (w_iter[w]) begin
        void'(place(c_vrd, rec_cycle + 1, due - 3, w, rnd(3) == 0));
        err_budget = 2 * T_MAX;
        for (int b = 0; b < w_k[w]; b++) begin
          beat = w_first[w] + b;
          if (rnd(5) < 2 && err_budget > 0) begin
            pad = (b == w_b[w] - 1) ? LANES * w_b[w] - w_n[w] : 0;
            top_lane = LANES - pad;
            lanes_used = 1 + rnd(3);
            for (int j = 0; j < lanes_used && err_budget > 0; j++) begin
              lane = rnd(top_lane);
              value = SYM_W'(1 + rnd((1 << SYM_W) - 1));
              if (b_err[beat][lane*SYM_W+:SYM_W] == '0) err_budget--;
              b_err[beat][lane*SYM_W+:SYM_W] = value;
            end
            b_has_err[beat] = 1'b1;
            void'(place(c_err, b_arrival[beat] + 2, due + b - 3, beat, rnd(3) == 0));
          end
        end
      end
    end

    // Expected output
    prev_out = -1000;
    for (int beat_i = 0; beat_i < nbeats; beat_i++) begin
      int w;
      bit good;
      w = b_word[beat_i];
      if (!w_detect[w]) begin
        b_out[beat_i] = w_v[w] + LATENCY + b_index[beat_i];
        if (b_out[beat_i] <= prev_out) $fatal(1, "generator broke the output order");
      end else begin
        b_out[beat_i] = b_arrival[beat_i] + D_BYPASS;
        if (b_out[beat_i] <= prev_out) b_out[beat_i] = prev_out + 1;
      end
      prev_out = b_out[beat_i];
      good = !w_detect[w] && w_ok[w];
      b_expect[beat_i] = b_data[beat_i] ^ ((good && b_has_err[beat_i]) ? b_err[beat_i] : '0);
      b_poison[beat_i] = !w_detect[w] && !good;
    end

    for (int w = 0; w < words; w++) begin
      int last_out;
      int prev_sts;
      last_out = b_out[w_first[w]+w_k[w]-1];
      prev_sts = (w > 0) ? w_sts[w-1] : -1000;
      w_symbols[w] = 0;
      w_bits[w] = 0;
      if (w_ok[w]) begin
        for (int b = 0; b < w_k[w]; b++) begin
          beat = w_first[w] + b;
          if (b_has_err[beat]) begin
            for (int l = 0; l < LANES; l++) begin
              if (b_err[beat][l*SYM_W+:SYM_W] != '0) w_symbols[w]++;
            end
            w_bits[w] += $countones(b_err[beat]);
          end
        end
      end
      // A detect-only status leaves with the last beat unless the previous status
      // or, for a cut word, the cutting SOC holds it back
      if (w_detect[w]) begin
        w_sts[w] = last_out;
        if (prev_sts + 1 > w_sts[w]) w_sts[w] = prev_sts + 1;
        if (w_cut[w] && w_e[w] + 1 + D_BYPASS > w_sts[w]) w_sts[w] = w_e[w] + 1 + D_BYPASS;
        w_sts_free[w] = prev_sts + 1 <= (w_cut[w] ? w_e[w] + 1 + D_BYPASS : last_out) &&
            last_out <= (w_cut[w] ? w_e[w] + 1 + D_BYPASS : w_e[w] + D_BYPASS);
      end else begin
        w_sts[w] = last_out + 2;
        w_sts_free[w] = 1'b0;
      end
    end
    if ($value$plusargs("show=%d", shown_word)) begin
      for (int w = shown_word - 3; w <= shown_word + 3; w++) begin
        if (w >= 0 && w < words)
          $display("word %0d: det %0b cut %0b iter %0b ok %0b k %0d v %0d e %0d first %0d out %0d..%0d sts %0d",
                   w, w_detect[w], w_cut[w], w_iter[w], w_ok[w], w_k[w], w_v[w], w_e[w],
                   b_arrival[w_first[w]], b_out[w_first[w]], b_out[w_first[w]+w_k[w]-1],
                   w_sts[w]);
      end
    end
    last_cycle = w_sts[words-1] + 8;
    if (last_cycle >= MAX_CYC) $fatal(1, "phase too long");
  endtask

  // Drive one cycle
  task automatic drive(int cycle);
    int beat;
    int w;
    ing_ts_now = ts_of(cycle);
    beat = c_row[cycle];
    ing_row_wr_s1 = beat != NONE;
    ing_row_addr_s1 = (beat != NONE) ? ROW_W'(beat) : '0;
    ing_row_data_s1 = (beat != NONE) ? b_data[beat] : '0;
    ing_row_first_s1 = (beat != NONE) && (b_index[beat] == 0);
    ing_row_detect_s1 = (beat != NONE) && w_detect[b_word[beat]];
    ing_row_ts_s1 = (beat != NONE) ? ts_of(b_arrival[beat]) : '0;
    w = c_rec[cycle];
    syn_end_valid = w != NONE;
    syn_end_desc = (w != NONE) ? pack_desc(w) : '0;
    syn_end_zero = (w != NONE) && w_zero[w];
    w = c_vrd[cycle];
    chn_vrd_valid = w != NONE;
    chn_vrd_seq = (w != NONE) ? SEQ_W'(w) : '0;
    chn_vrd_ok = (w != NONE) && w_ok[w];
    beat = c_err[cycle];
    fny_err_wr = beat != NONE;
    fny_err_row = (beat != NONE) ? ROW_W'(beat) : '0;
    fny_err_data = (beat != NONE) ? b_err[beat] : '0;
  endtask

  task automatic drive_idle();
    ing_row_wr_s1 = 1'b0;
    ing_row_addr_s1 = '0;
    ing_row_data_s1 = '0;
    ing_row_first_s1 = 1'b0;
    ing_row_detect_s1 = 1'b0;
    ing_row_ts_s1 = '0;
    syn_end_valid = 1'b0;
    syn_end_desc = '0;
    syn_end_zero = 1'b0;
    chn_vrd_valid = 1'b0;
    chn_vrd_seq = '0;
    chn_vrd_ok = 1'b0;
    fny_err_wr = 1'b0;
    fny_err_row = '0;
    fny_err_data = '0;
  endtask

  // Scoreboard
  int errors;
  int items_failed;
  int beats_checked;
  int status_checked;
  int out_index;
  int sts_index;
  int complete_sts_delay_max;
  int cut_sts_delay_max;
  int complete_sts_free;
  int cut_sts_free;
  int detect_beats;
  int detect_delay_max;

  // Buffer occupancy peaks
  int rows_peak;
  int words_peak;

  always @(negedge clk) begin
    if ($countones(dut.row_full) > rows_peak) rows_peak = $countones(dut.row_full);
    if ($countones(dut.sched_valid) > words_peak) words_peak = $countones(dut.sched_valid);
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  task automatic check(int cycle);
    int w;
    int beat;
    int errors_before;
    errors_before = errors;
    if ($isunknown({cor_out_valid, cor_sts_valid})) fail($sformatf("cycle %0d: unknown valid", cycle));
    if (cor_out_valid) begin
      beat = out_index;
      if (beat >= nbeats) fail($sformatf("cycle %0d: beat beyond the last word", cycle));
      else begin
        w = b_word[beat];
        if (b_out[beat] != cycle)
          fail($sformatf("cycle %0d: word %0d beat %0d expected in cycle %0d", cycle, w,
                         b_index[beat], b_out[beat]));
        if (cor_out_soc !== (b_index[beat] == 0))
          fail($sformatf("cycle %0d: word %0d beat %0d soc %0b", cycle, w, b_index[beat],
                         cor_out_soc));
        if (cor_out_poison !== b_poison[beat])
          fail($sformatf("cycle %0d: word %0d beat %0d poison %0b", cycle, w, b_index[beat],
                         cor_out_poison));
        if (cor_out_data !== b_expect[beat])
          fail($sformatf("cycle %0d: word %0d beat %0d data mismatch", cycle, w, b_index[beat]));
        b_delay[beat] = cycle - b_arrival[beat];
        if (w_detect[w]) begin
          detect_beats++;
          if (cycle - b_arrival[beat] > detect_delay_max)
            detect_delay_max = cycle - b_arrival[beat];
        end
        beats_checked++;
      end
      out_index++;
    end else if (out_index < nbeats && b_out[out_index] <= cycle) begin
      fail($sformatf("cycle %0d: beat %0d of word %0d missing", cycle, b_index[out_index],
                     b_word[out_index]));
      out_index++;
    end

    if (cor_sts_valid) begin
      w = sts_index;
      if (w >= nwords) fail($sformatf("cycle %0d: status beyond the last word", cycle));
      else begin
        if (cycle != w_sts[w])
          fail($sformatf("cycle %0d: status of word %0d expected in cycle %0d", cycle, w, w_sts[w]));
        if (cor_sts_detect !== w_detect[w]) fail($sformatf("word %0d: status detect", w));
        if (cor_sts_cut !== w_cut[w]) fail($sformatf("word %0d: status cut", w));
        if (cor_sts_uncorr !== (w_detect[w] ? (!w_zero[w] || w_cut[w]) : !w_ok[w]))
          fail($sformatf("word %0d: status uncorr %0b", w, cor_sts_uncorr));
        if (cor_sts_symbols !== L_W'(w_symbols[w]))
          fail($sformatf("word %0d: symbols %0d, expected %0d", w, cor_sts_symbols, w_symbols[w]));
        if (cor_sts_bits !== BITCNT_W'(w_bits[w]))
          fail($sformatf("word %0d: bits %0d, expected %0d", w, cor_sts_bits, w_bits[w]));
        if (cor_sts_erasures !== F_W'(w_f[w]))
          fail($sformatf("word %0d: erasures %0d, expected %0d", w, cor_sts_erasures, w_f[w]));
        // Delay from the word's end on the input, for words that nothing holds back
        if (w_sts_free[w] && !w_cut[w]) begin
          complete_sts_free++;
          if (cycle - w_e[w] > complete_sts_delay_max) complete_sts_delay_max = cycle - w_e[w];
        end
        if (w_sts_free[w] && w_cut[w]) begin
          cut_sts_free++;
          if (cycle - (w_e[w] + 1) > cut_sts_delay_max) cut_sts_delay_max = cycle - (w_e[w] + 1);
        end
        status_checked++;
      end
      sts_index++;
    end else if (sts_index < nwords && w_sts[sts_index] < cycle) begin
      fail($sformatf("cycle %0d: status of word %0d missing", cycle, sts_index));
      sts_index++;
    end
    if (errors != errors_before) items_failed++;
  endtask

  task automatic check_quiet(string when);
    if ({cor_out_valid, cor_out_soc, cor_out_poison, cor_sts_valid} !== 4'b0000) begin
      fail($sformatf("output active %s", when));
      items_failed++;
    end
  endtask

  // Run a phase, optionally cut short by a reset in cycle stop_at
  task automatic run_phase(int stop_at);
    int last;
    out_index = 0;
    sts_index = 0;
    last = (stop_at > 0) ? stop_at : last_cycle;
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle <= last; cycle++) begin
      @(negedge clk);
      if (cycle == 0) check_quiet("in the first cycle after reset");
      drive(cycle);
      check(cycle);
    end
    if (stop_at == 0 && (out_index != nbeats || sts_index != nwords))
    begin
      fail($sformatf("phase ended with %0d of %0d beats and %0d of %0d statuses", out_index,
                     nbeats, sts_index, nwords));
      items_failed++;
    end
    drive_idle();
    rst_n = 1'b0;
    repeat (2 + rnd(4)) begin
      @(negedge clk);
      check_quiet("during reset");
    end
  endtask

  function automatic int add_word(int w, bit detect, int idle_cycles, int beats);
    sc_detect[w] = detect;
    sc_idle[w] = idle_cycles;
    sc_k[w] = beats;
    return w + 1;
  endfunction

  // Correct-mode words, then detect-only words under continuous traffic, then
  // detect-only words after idle gaps, then a short cut word behind a correct one,
  // then runs of one-beat cut words (SOC held high) alone and behind a correct one
  task automatic script_switch();
    int w;
    w = 0;
    scripted = 1'b1;
    for (int i = 0; i < 4; i++) w = add_word(w, 1'b0, 0, 0);
    for (int i = 0; i < 6; i++) w = add_word(w, 1'b1, 0, 0);
    for (int i = 0; i < 16; i++) w = add_word(w, 1'b1, 7, 0);
    for (int i = 0; i < 6; i++) begin
      w = add_word(w, 1'b0, 0, 0);
      w = add_word(w, 1'b1, 0, 1);
      w = add_word(w, 1'b1, 0, 0);
    end
    w = add_word(w, 1'b1, 120, 0);
    for (int i = 0; i < 12; i++) w = add_word(w, 1'b1, 0, 1);
    w = add_word(w, 1'b0, 0, 0);
    for (int i = 0; i < 8; i++) w = add_word(w, 1'b1, 0, 1);
    w = add_word(w, 1'b1, 0, 0);
    w = add_word(w, 1'b1, 30, 2);
    w = add_word(w, 1'b1, 3, 0);
    generate_phase(w, 0, 0, 0);
    scripted = 1'b0;
  endtask

  // The delay of a detect-only beat is LATENCY right after a correct-mode word
  // under continuous traffic, and each idle input cycle takes one cycle off it
  task automatic check_switch_delays();
    int first;
    int prev;
    int idle_cycles;
    int expected;
    for (int w = 4; w < 26; w++) begin
      first = w_first[w];
      prev = first - 1;
      idle_cycles = b_arrival[first] - b_arrival[prev] - 1;
      if (w < 10) expected = LATENCY;
      else expected = (b_delay[prev] - idle_cycles > D_BYPASS) ? b_delay[prev] - idle_cycles : D_BYPASS;
      if (b_delay[first] != expected) begin
        fail($sformatf("word %0d: detect delay %0d after %0d idle cycles, expected %0d", w,
                       b_delay[first], idle_cycles, expected));
        items_failed++;
      end
    end
    if (b_delay[w_first[25]] != D_BYPASS) begin
      fail("detect delay did not drain to D_BYPASS");
      items_failed++;
    end
  endtask

  initial begin
    int seed;
    int words;
    int phases;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() & 32'h7fff_ffff);
    if (!$value$plusargs("words=%d", words)) words = 600;
    if (!$value$plusargs("phases=%d", phases)) phases = 4;
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h0101_0101 + 1);
    errors = 0;
    rows_peak = 0;
    words_peak = 0;
    items_failed = 0;
    beats_checked = 0;
    status_checked = 0;
    complete_sts_delay_max = 0;
    cut_sts_delay_max = 0;
    complete_sts_free = 0;
    cut_sts_free = 0;
    detect_delay_max = 0;
    detect_beats = 0;
    drive_idle();
    repeat (3) @(negedge clk);

    if (DETECT_EN != 0) begin
      script_switch();
      run_phase(0);
      check_switch_delays();
    end

    for (int phase = 0; phase < phases; phase++) begin
      case (phase % 4)
        0: generate_phase(words, 50, 10, 10);
        1: generate_phase(words, 80, 30, 25);
        2: generate_phase(words, 20, 0, 5);
        default: generate_phase(words, 50, 20, 40);
      endcase
      // Every other phase is cut short by a reset with words in flight
      run_phase((phase % 2 == 1) ? last_cycle / 2 + rnd(last_cycle / 4) : 0);
    end

    $display("tb_corrector: seed %0d, %0d beats and %0d statuses checked, %0d detect beats",
             seed, beats_checked, status_checked, detect_beats);
    $display("tb_corrector: longest detect delay %0d", detect_delay_max);
    $display("tb_corrector: detect status once drained, at most %0d after the last input beat (%0d words), at most %0d after the cutting SOC (%0d cut words)",
             complete_sts_delay_max, complete_sts_free, cut_sts_delay_max, cut_sts_free);
    $display("tb_corrector: peak occupancy %0d of %0d rows, %0d of %0d words", rows_peak, ROWS,
             words_peak, WORDS);
    if (beats_checked == 0 || status_checked == 0) begin
      fail("nothing was checked");
      items_failed++;
    end
    if (DETECT_EN != 0 && (complete_sts_free == 0 || cut_sts_free == 0)) begin
      fail("no drained detect-only word to measure the status delay on");
      items_failed++;
    end
    if (complete_sts_delay_max > D_BYPASS || cut_sts_delay_max > D_BYPASS) begin
      fail($sformatf("detect status delay above %0d cycles", D_BYPASS));
      items_failed++;
    end
    $display("tb_corrector: %0d passed, %0d failed", beats_checked + status_checked - items_failed,
             items_failed);
    $finish;
  end

endmodule
