// Top-level testbench classes: stimulus, channel, drivers, monitor and scoreboard

`include "acf_tb_defs.svh"

package acf_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_model_pkg::*;

  // Build
  localparam int SYM_W = `ACF_SYM_W;
  localparam int LANES = `ACF_LANES;
  localparam int T_MAX = `ACF_T_MAX;
  localparam int N_MAX = `ACF_N_MAX;
  localparam int FIELD_POLY = `ACF_FIELD_POLY;
  localparam int FCR = `ACF_FCR;
  localparam bit ERASURE_EN = `ACF_ERASURE_EN;
  localparam bit ENCODER_EN = `ACF_ENCODER_EN;
  localparam bit DETECT_EN = `ACF_DETECT_EN;
  localparam bit HISTOGRAM_EN = `ACF_HISTOGRAM_EN;

  localparam int DATA_W = SYM_W * LANES;
  localparam int B_MAX = (N_MAX + LANES - 1) / LANES;
  localparam int LATENCY = `ACF_LATENCY;
  localparam int D_BYPASS = 4;
  localparam int ENC_LATENCY = B_MAX + 3;
  localparam int STS_CORRECT_DELAY = 2;
  localparam int WORD_COUNT_DELAY = 2;
  localparam int STRAY_COUNT_DELAY = 3;
  localparam int ERASURE_SAT = 2 * T_MAX + 1;
  localparam int SYM_MASK = (1 << SYM_W) - 1;

  typedef bit [DATA_W-1:0] beat_t;
  typedef bit [LANES-1:0] lanes_t;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_FEATURES = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_RX_CODE = 12'h010;
  localparam bit [11:0] REG_RX_ACTIVE = 12'h014;
  localparam bit [11:0] REG_TX_CODE = 12'h018;
  localparam bit [11:0] REG_TX_ACTIVE = 12'h01C;
  localparam bit [11:0] REG_WORDS = 12'h040;
  localparam bit [11:0] REG_CORR_WORDS = 12'h048;
  localparam bit [11:0] REG_UNCORR_WORDS = 12'h050;
  localparam bit [11:0] REG_CORR_SYMS = 12'h058;
  localparam bit [11:0] REG_CORR_BITS = 12'h060;
  localparam bit [11:0] REG_FRAME_ERRS = 12'h068;
  localparam bit [11:0] REG_HIST = 12'h080;
  localparam int HIST_BINS = 16;
  localparam int NUM_COUNTERS = 6 + HIST_BINS;
  localparam bit [31:0] ID_VALUE = 32'hACF0_0100;

  localparam int MAX_ERROR_PRINTS = 30;
  localparam realtime RELEASE_DELAY = 0.1ns;

  // Mismatches are printed and counted here, and the test raises one $error
  // at the end. We do it this way because Verilator stops at the first $error,
  // which would lose the closing pass/fail line.
  class acf_log;
    static int errors = 0;
    static int word_errors = 0;
    static longint cycle = 0;

    static function void error(string msg);
      errors++;
      if (errors <= MAX_ERROR_PRINTS) $display("ERROR [cycle %0d] %s", cycle, msg);
      else if (errors == MAX_ERROR_PRINTS + 1) $display("ERROR further messages suppressed");
    endfunction
  endclass

  // Port-level scenarios, counted by the cover monitor for the tests
  localparam int COVER_RX_CODE_CHANGE_FULL = 0;
  localparam int COVER_TX_CODE_CHANGE_BUSY = 1;
  localparam int COVER_CORRECT_TO_DETECT = 2;
  localparam int COVER_DETECT_TO_CORRECT = 3;
  localparam int COVER_ERASURES_OVER_LIMIT = 4;
  localparam int COVER_PAD_LANE_ERASURE = 5;
  localparam int COVER_RESET_MID_WORD = 6;
  localparam int COVER_POINTS = 7;

  class acf_port_cover;
    static int hits[COVER_POINTS];
    static
    string
    names[COVER_POINTS] = '{
        "rx_code_change_full",
        "tx_code_change_busy",
        "correct_to_detect",
        "detect_to_correct",
        "erasures_over_limit",
        "pad_lane_erasure",
        "reset_mid_word"
    };

    static function void hit(int point);
      hits[point]++;
    endfunction
  endclass

  // Seeded generator for bulk draws
  class acf_rng;
    longint unsigned state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'h0123_4567_89AB_CDEF;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction

    function int unsigned symbol();
      return next() & SYM_MASK;
    endfunction

    function int unsigned nonzero_symbol();
      int unsigned v;
      do v = next() & SYM_MASK; while (v == 0);
      return v;
    endfunction

    function int weighted(int weights[]);
      int total, pick;
      total = 0;
      foreach (weights[i]) total += weights[i];
      pick = range(0, total - 1);
      foreach (weights[i]) begin
        if (pick < weights[i]) return i;
        pick -= weights[i];
      end
      return 0;
    endfunction
  endclass

  // Own field arithmetic for the independent codeword check
  class acf_tb_field;
    int unsigned exp_table[];
    int unsigned log_table[];
    int order;

    function new();
      int unsigned x;
      order = SYM_MASK;
      exp_table = new[order];
      log_table = new[order + 1];
      x = 1;
      for (int i = 0; i < order; i++) begin
        exp_table[i] = x;
        log_table[x] = i;
        x = x << 1;
        if (x > SYM_MASK) x ^= FIELD_POLY;
      end
    endfunction

    function int unsigned mul_alpha_pow(int unsigned a, int e);
      if (a == 0) return 0;
      return exp_table[(log_table[a]+e)%order];
    endfunction

    // r(alpha^(FCR+j)) for j = 0 .. 2t-1, symbol p at degree n-1-p
    function bit is_codeword(int unsigned word[], int n, int t);
      for (int j = 0; j < 2 * t; j++) begin
        int unsigned acc;
        acc = 0;
        for (int p = 0; p < n; p++) acc = mul_alpha_pow(acc, FCR + j) ^ word[p];
        if (acc != 0) return 0;
      end
      return 1;
    endfunction
  endclass

  function automatic int beats_of(int n);
    return (n + LANES - 1) / LANES;
  endfunction

  function automatic int unsigned get_sym(beat_t data, int lane);
    return int'(data[lane*SYM_W+:SYM_W]);
  endfunction

  function automatic string code_str(acf_code c);
    string text;
    text = $sformatf("n=%0d t=%0d limit=%0d", c.n, c.t, c.limit);
    if (c.detect) text = {text, " detect"};
    return text;
  endfunction

  function automatic acf_code make_code(int n, int t, int limit, bit detect = 0);
    acf_code c;
    c = new();
    c.n = n;
    c.t = t;
    c.limit = limit;
    c.detect = detect;
    return c;
  endfunction

  function automatic bit same_code(acf_code a, acf_code b);
    return a.n == b.n && a.t == b.t && a.limit == b.limit && a.detect == b.detect;
  endfunction

  function automatic bit code_legal(acf_code c);
    return c.t >= 1 && c.t <= T_MAX && c.n <= N_MAX && c.n > LANES * c.t && c.limit <= c.t &&
        (!c.detect || DETECT_EN);
  endfunction

  function automatic bit [31:0] code_to_reg(acf_code c);
    bit [31:0] r;
    r = '0;
    r[9:0] = c.n[9:0];
    r[19:16] = c.t[3:0];
    r[27:24] = c.limit[3:0];
    r[31] = c.detect;
    return r;
  endfunction

  function automatic acf_code reg_to_code(bit [31:0] r);
    return make_code(int'(r[9:0]), int'(r[19:16]), int'(r[27:24]), r[31]);
  endfunction

  // One word as the channel delivers it to the receive port
  class acf_word;
    int id;
    acf_code code;
    int unsigned sent[];
    int unsigned rx[];
    bit erased[];
    beat_t pad_data;
    lanes_t pad_erase;
    int gap_before[];
    int cut_beats;
    int errors;
    int erasures;
    string pattern;

    function new(acf_code code);
      int beats;
      this.code = code;
      beats = beats_of(code.n);
      sent = new[code.n];
      rx = new[code.n];
      erased = new[code.n];
      gap_before = new[beats];
      foreach (gap_before[b]) gap_before[b] = 0;
      cut_beats = 0;
      pattern   = "clean";
    endfunction

    function int beats();
      return beats_of(code.n);
    endfunction

    function int beats_to_send();
      return (cut_beats > 0 && cut_beats < beats()) ? cut_beats : beats();
    endfunction

    function beat_t beat_data(int b);
      beat_t d;
      d = pad_data;
      for (int lane = 0; lane < LANES; lane++) begin
        int p;
        p = b * LANES + lane;
        if (p < code.n) d[lane*SYM_W+:SYM_W] = rx[p][SYM_W-1:0];
      end
      return d;
    endfunction

    function lanes_t beat_erase(int b);
      lanes_t m;
      m = pad_erase;
      for (int lane = 0; lane < LANES; lane++) begin
        int p;
        p = b * LANES + lane;
        if (p < code.n) m[lane] = erased[p];
      end
      return m;
    endfunction

    function void count();
      errors   = 0;
      erasures = 0;
      foreach (rx[p]) begin
        if (erased[p]) erasures++;
        else if (rx[p] != sent[p]) errors++;
      end
    endfunction

    // Within the decoding radius under the active erasure handling
    function bit within_radius();
      int e, f;
      e = 0;
      f = 0;
      foreach (rx[p]) begin
        if (ERASURE_EN && erased[p]) f++;
        else if (rx[p] != sent[p]) e++;
      end
      return 2 * e + f <= 2 * code.limit;
    endfunction
  endclass

  // Behavioural channel: builds codewords and corrupts them
  class acf_channel;
    acf_rng rng;
    acf_rs_model model;
    bit touched[];
    int next_id;

    function new(acf_rng rng, acf_rs_model model);
      this.rng = rng;
      this.model = model;
      next_id = 0;
    endfunction

    function acf_word new_word(acf_code c, bit zero = 0);
      acf_word w;
      int unsigned msg[];
      int unsigned cw[];
      w = new(c);
      w.id = next_id++;
      msg = new[c.n - 2 * c.t];
      foreach (msg[i]) msg[i] = zero ? 0 : rng.symbol();
      model.encode(c, msg, cw);
      foreach (cw[p]) begin
        w.sent[p] = cw[p];
        w.rx[p] = cw[p];
        w.erased[p] = 0;
      end
      for (int i = 0; i < DATA_W; i += 32) w.pad_data[i+:32] = rng.next();
      w.pad_erase = lanes_t'(rng.next());
      touched = new[c.n];
      return w;
    endfunction

    function void hit(acf_word w, int p);
      w.rx[p] = w.sent[p] ^ rng.nonzero_symbol();
      touched[p] = 1;
    endfunction

    function int free_position(acf_word w, int lo, int hi);
      int p;
      int tries;
      tries = 0;
      do begin
        p = rng.range(lo, hi);
        tries++;
      end while (touched[p] && tries < 10000);
      if (touched[p]) for (p = lo; p <= hi && touched[p]; p++);
      return p;
    endfunction

    function void random_errors(acf_word w, int e, int lo = 0, int hi = -1);
      if (hi < 0) hi = w.code.n - 1;
      repeat (e) hit(w, free_position(w, lo, hi));
    endfunction

    // Mark f erasures. Erased symbols get a random value, which may happen to be
    // right, unless on_correct leaves them as sent.
    function void erasures(acf_word w, int f, bit on_correct = 0);
      repeat (f) begin
        int p;
        p = free_position(w, 0, w.code.n - 1);
        touched[p] = 1;
        w.erased[p] = 1;
        if (!on_correct) w.rx[p] = rng.symbol();
      end
    endfunction

    function void one_beat(acf_word w, int e);
      int beat, lo, hi;
      beat = rng.range(0, w.beats() - 1);
      lo   = beat * LANES;
      hi   = lo + LANES - 1;
      if (hi >= w.code.n) hi = w.code.n - 1;
      if (hi - lo + 1 < e) begin
        lo = 0;
        hi = LANES - 1;
      end
      random_errors(w, e, lo, hi);
      w.pattern = "one_beat";
    endfunction

    function void edges(acf_word w, int e);
      int n;
      n = w.code.n;
      if (e >= 1) hit(w, 0);
      if (e >= 2) hit(w, n - 1);
      if (e >= 3) hit(w, free_position(w, n - 2 * w.code.t, n - 1));
      if (e > 3) random_errors(w, e - 3);
      w.pattern = "edges";
    endfunction

    function void burst(acf_word w, int e);
      int start;
      start = rng.range(0, w.code.n - e);
      for (int p = start; p < start + e; p++) hit(w, p);
      w.pattern = "burst";
    endfunction

    // One lane stuck in every beat, optionally flagged as erased
    function int dead_lane(acf_word w, bit marked);
      int lane, count;
      lane  = rng.range(0, LANES - 1);
      count = 0;
      for (int p = lane; p < w.code.n; p += LANES) begin
        if (marked) begin
          w.erased[p] = 1;
          w.rx[p] = rng.symbol();
        end else begin
          w.rx[p] = w.sent[p] ^ rng.nonzero_symbol();
        end
        touched[p] = 1;
        count++;
      end
      w.pattern = marked ? "dead_lane_erased" : "dead_lane";
      return count;
    endfunction

    // Independent symbol errors with probability errors_per_word / n each
    function void binomial(acf_word w, real errors_per_word);
      longint threshold;
      threshold = longint'(errors_per_word / w.code.n * 4294967295.0);
      foreach (w.rx[p]) if (longint'(rng.next()) < threshold) hit(w, p);
      w.pattern = "binomial";
    endfunction

    function void gaps(acf_word w, int percent, int max_gap);
      foreach (w.gap_before[b]) w.gap_before[b] = rng.chance(percent) ? rng.range(1, max_gap) : 0;
    endfunction
  endclass

  // A counter increment and the first cycle whose held value includes it
  typedef struct {
    longint shows;
    int index;
    longint unsigned amount;
  } acf_count_event;

  // Everything the testbench knows about a word seen on an input port
  class acf_exp_word;
    int seq;
    acf_code code;
    acf_word source;
    bit detect;
    int beats_total;
    beat_t in_data[$];
    lanes_t in_erase[$];
    longint in_cycle[$];
    bit ended;
    bit cut;
    longint end_cycle;
    longint virtual_start;
    beat_t out_data[$];
    bit poison;
    bit uncorr;
    int symbols;
    int bits;
    int erasures;
    int beats_out;
    longint out_cycle[$];
    beat_t obs_data[$];
    bit obs_poison;
    bit obs_uncorr;
    bit late_reported;
    bit status_seen;
    longint status_cycle;
    bit failed;

    function new(int seq, acf_code code);
      this.seq = seq;
      this.code = code;
      detect = code.detect;
      beats_total = beats_of(code.n);
    endfunction

    function int k();
      return in_data.size();
    endfunction

    function void fail(string msg);
      failed = 1;
      acf_log::word_errors++;
      acf_log::error($sformatf("word %0d (%s): %s", seq, code_str(code), msg));
    endfunction
  endclass

  // Receive and transmit scoreboard with the register model
  class acf_scoreboard;
    acf_rs_model model;
    acf_tb_field field;

    // Codes
    acf_code rx_active, rx_pending, tx_active, tx_pending;
    bit [31:0] rx_reg, tx_reg;
    bit cfg_err;

    // Counters as held by the block, and increments not yet shown
    longint unsigned counters[NUM_COUNTERS];
    longint unsigned capture;
    acf_count_event counter_events[$];
    int counter_reads;
    longint last_counter_read;

    // Receive framing
    bit rx_in_word;
    bit rx_seen_soc;
    acf_exp_word rx_cur;
    acf_exp_word rx_words[$];
    int rx_seq;
    longint rx_last_out;
    longint rx_last_status;
    acf_word sent_queue[$];

    // Transmit framing
    bit tx_in_word;
    acf_exp_word tx_cur;
    acf_exp_word tx_words[$];
    int tx_seq;

    // Results
    int passed;
    int failed;
    int tx_passed;
    int tx_failed;
    int stray_beats;
    longint last_stray;
    int same_cycle_writes;
    int latencies[$];
    acf_exp_word finished[$];
    acf_exp_word tx_finished[$];
    bit keep_finished;

    function new(acf_rs_model model);
      this.model = model;
      field = new();
      keep_finished = 0;
      reset();
      passed = 0;
      failed = 0;
      counter_reads = 0;
      tx_passed = 0;
      tx_failed = 0;
    endfunction

    function acf_code default_code();
      return make_code(N_MAX, T_MAX, T_MAX, 0);
    endfunction

    // Words in flight are lost at reset
    function void reset();
      rx_active = default_code();
      tx_active = make_code(N_MAX, T_MAX, 0, 0);
      rx_pending = null;
      tx_pending = null;
      rx_reg = code_to_reg(rx_active);
      tx_reg = code_to_reg(tx_active);
      cfg_err = 0;
      foreach (counters[i]) counters[i] = 0;
      capture = 0;
      counter_events.delete();
      rx_in_word = 0;
      rx_seen_soc = 0;
      rx_cur = null;
      rx_words.delete();
      sent_queue.delete();
      rx_last_out = -1000;
      rx_last_status = -1000;
      tx_in_word = 0;
      tx_cur = null;
      tx_words.delete();
    endfunction

    function int count_erasures(acf_exp_word w);
      int f;
      f = 0;
      if (!ERASURE_EN) return 0;
      foreach (w.in_erase[b]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (b * LANES + lane < w.code.n && w.in_erase[b][lane]) f++;
        end
      end
      return f;
    endfunction

    //------------------------------------------------------------------
    // Receive input
    //------------------------------------------------------------------
    function void rx_input(bit valid, bit soc, beat_t data, lanes_t erase, longint cycle);
      if (!valid) return;

      if (soc) begin
        if (rx_in_word) rx_end_word(1, cycle - 1);
        if (rx_pending != null) begin
          rx_active  = rx_pending;
          rx_pending = null;
        end
        rx_seen_soc = 1;
        rx_in_word = 1;
        rx_cur = new(rx_seq, rx_active);
        rx_seq++;
        while (sent_queue.size() > 0 && rx_cur.source == null) begin
          acf_word candidate;
          candidate = sent_queue.pop_front();
          if (candidate.beat_data(0) == data) rx_cur.source = candidate;
        end
        rx_words.push_back(rx_cur);
      end else if (!rx_in_word) begin
        if (rx_seen_soc) begin
          stray_beats++;
          last_stray = cycle;
          count(5, 1, cycle + STRAY_COUNT_DELAY);
        end
        return;
      end

      rx_cur.in_data.push_back(data);
      rx_cur.in_erase.push_back(erase);
      rx_cur.in_cycle.push_back(cycle);
      if (rx_cur.detect) rx_cur.out_data.push_back(data);
      if (rx_cur.k() == rx_cur.beats_total) rx_end_word(0, cycle);
    endfunction

    function void rx_end_word(bit cut, longint end_cycle);
      acf_exp_word w;
      int n, k;
      int unsigned rx[];
      int unsigned out[];
      bit erased[];

      w = rx_cur;
      rx_in_word = 0;
      w.ended = 1;
      w.cut = cut;
      w.end_cycle = end_cycle;
      k = w.k();
      w.virtual_start = end_cycle - k + 1;
      w.erasures = count_erasures(w);
      if (w.erasures > ERASURE_SAT) w.erasures = ERASURE_SAT;
      n = w.code.n;

      if (cut) begin
        w.uncorr = 1;
        w.poison = !w.detect;
        if (!w.detect) foreach (w.in_data[b]) w.out_data.push_back(w.in_data[b]);
        return;
      end

      rx = new[n];
      erased = new[n];
      for (int p = 0; p < n; p++) begin
        rx[p] = get_sym(w.in_data[p/LANES], p % LANES);
        erased[p] = ERASURE_EN && w.in_erase[p/LANES][p%LANES];
      end

      if (w.detect) begin
        w.uncorr = !field.is_codeword(rx, n, w.code.t);
        w.poison = 0;
        return;
      end

      out = new[n] (rx);
      if (count_erasures(w) <= 2 * w.code.t) begin
        acf_dec_result res;
        res = model.decode(w.code, rx, erased);
        if (res.corrected) begin
          foreach (out[p]) out[p] = res.word[p];
          w.uncorr = 0;
        end else begin
          w.uncorr = 1;
        end
      end else begin
        w.uncorr = 1;
      end
      w.poison = w.uncorr;

      // Independent invariants on the expected word
      if (!w.uncorr) begin
        int changed, changed_free, f;
        changed = 0;
        changed_free = 0;
        f = 0;
        foreach (out[p]) begin
          if (erased[p]) f++;
          if (out[p] != rx[p]) begin
            changed++;
            if (!erased[p]) changed_free++;
            w.bits += $countones(out[p] ^ rx[p]);
          end
        end
        w.symbols = changed;
        if (!field.is_codeword(out, n, w.code.t)) w.fail("reference model returned a non-codeword");
        if (2 * changed_free + f > 2 * w.code.limit)
          w.fail("reference model corrected beyond the limit");
      end
      if (w.source != null && same_code(w.source.code, w.code) && w.source.within_radius()) begin
        foreach (out[p]) begin
          if (out[p] != w.source.sent[p]) begin
            w.fail($sformatf(
                   "reference model does not return the sent codeword (%s)", w.source.pattern));
            break;
          end
        end
      end

      for (int b = 0; b < k; b++) begin
        beat_t d;
        d = w.in_data[b];
        for (int lane = 0; lane < LANES; lane++) begin
          int p;
          p = b * LANES + lane;
          if (p < n) d[lane*SYM_W+:SYM_W] = out[p][SYM_W-1:0];
        end
        w.out_data.push_back(d);
      end
    endfunction

    //------------------------------------------------------------------
    // Receive output and status
    //------------------------------------------------------------------
    function acf_exp_word next_out_word();
      foreach (rx_words[i])
      if (rx_words[i].beats_out < rx_words[i].beats_total &&
                                !(rx_words[i].ended && rx_words[i].beats_out == rx_words[i].k()))
        return rx_words[i];
      return null;
    endfunction

    function longint expected_out_cycle(acf_exp_word w);
      int b;
      b = w.beats_out;
      if (w.detect) begin
        longint a;
        if (b >= w.in_cycle.size()) return -1;
        a = w.in_cycle[b] + D_BYPASS;
        return (a > rx_last_out + 1) ? a : rx_last_out + 1;
      end
      if (!w.ended) return -1;
      return w.virtual_start + LATENCY + b;
    endfunction

    function void rx_output(bit valid, bit soc, beat_t data, bit poison, longint cycle);
      acf_exp_word w;
      longint expect_at;
      int b;

      w = next_out_word();
      expect_at = (w == null) ? -1 : expected_out_cycle(w);

      if (!valid) begin
        if (w != null && expect_at >= 0 && cycle >= expect_at && !w.late_reported) begin
          w.late_reported = 1;
          w.fail($sformatf("beat %0d missing, due in cycle %0d", w.beats_out, expect_at));
        end
        return;
      end

      if (w == null) begin
        acf_log::error("output beat with no word expected");
        return;
      end

      b = w.beats_out;
      if (expect_at < 0) w.fail($sformatf("beat %0d left before its input was complete", b));
      else if (cycle != expect_at && !w.late_reported)
        w.fail($sformatf("beat %0d left in cycle %0d, due in %0d", b, cycle, expect_at));
      if (soc != (b == 0)) w.fail($sformatf("beat %0d has soc %0b", b, soc));
      if (b < w.out_data.size()) begin
        if (data != w.out_data[b]) begin
          int lanes_bad;
          lanes_bad = 0;
          for (int lane = 0; lane < LANES; lane++)
          if (get_sym(data, lane) != get_sym(w.out_data[b], lane)) lanes_bad++;
          w.fail($sformatf(
                 "beat %0d data differs in %0d lanes (uncorr expected %0b)", b, lanes_bad, w.uncorr
                 ));
        end
      end else begin
        w.fail($sformatf("beat %0d has no expected data", b));
      end
      if (poison != w.poison)
        w.fail($sformatf("beat %0d poison %0b, expected %0b", b, poison, w.poison));

      if (b == 0 && w.in_cycle.size() > 0) latencies.push_back(int'(cycle - w.in_cycle[0]));
      w.obs_data.push_back(data);
      w.obs_poison |= poison;
      w.out_cycle.push_back(cycle);
      w.beats_out++;
      rx_last_out = cycle;
      retire();
    endfunction

    // Latest cycle for a status once every beat has left. A detect-only
    // status is due with the last output beat, or one cycle after the
    // previous status. A cut one may wait until D_BYPASS after the cutting
    // SOC, which is the first cycle the cut is known.
    function longint status_deadline(acf_exp_word w);
      longint last, due;
      last = w.out_cycle[w.out_cycle.size()-1];
      if (!w.detect) return last + STS_CORRECT_DELAY;
      due = (last > rx_last_status + 1) ? last : rx_last_status + 1;
      if (w.cut && w.end_cycle + 1 + D_BYPASS > due) due = w.end_cycle + 1 + D_BYPASS;
      return due;
    endfunction

    // Detect-only status after the last input beat, or after the cutting SOC
    function int status_after_input(acf_exp_word w);
      if (!w.status_seen || w.k() == 0) return -1;
      return int'(w.status_cycle - (w.cut ? w.end_cycle + 1 : w.in_cycle[w.k()-1]));
    endfunction

    function void rx_status(bit valid, bit uncorr, bit detect, bit cut, int symbols, int bits,
                            int erasures, longint cycle);
      acf_exp_word w;
      longint shows;
      int bin;
      w = null;
      foreach (rx_words[i])
      if (!rx_words[i].status_seen) begin
        w = rx_words[i];
        break;
      end

      if (!valid) begin
        if (w != null && w.ended && w.beats_out == w.k() && w.k() > 0 && !w.late_reported) begin
          longint last;
          last = w.out_cycle[w.out_cycle.size()-1];
          if (cycle > status_deadline(w)) begin
            w.late_reported = 1;
            w.fail($sformatf(
                   "status missing, due by %0d, last beat in %0d", status_deadline(w), last));
          end
        end
        return;
      end

      if (w == null || !w.ended) begin
        acf_log::error("status with no finished word expected");
        return;
      end

      w.status_seen  = 1;
      w.status_cycle = cycle;
      w.obs_uncorr   = uncorr;
      if (w.detect) begin
        longint due;
        int delay;
        if (w.beats_out == w.k() && !w.late_reported) begin
          due   = status_deadline(w);
          delay = status_after_input(w);
          if (cycle > due)
            w.fail($sformatf(
                   "detect-only status in cycle %0d, due by %0d, %0d cycles after the %s",
                   cycle,
                   due,
                   delay,
                   w.cut ? "cutting SOC" : "last input beat"
                   ));
        end
      end else begin
        if (w.beats_out != w.k()) w.fail("status before the last output beat");
        else if (cycle != w.out_cycle[w.out_cycle.size()-1] + STS_CORRECT_DELAY)
          w.fail($sformatf(
                 "status in cycle %0d, last beat in %0d", cycle, w.out_cycle[w.out_cycle.size()-1]
                 ));
      end
      rx_last_status = cycle;
      if (uncorr != w.uncorr) w.fail($sformatf("sts_uncorr %0b, expected %0b", uncorr, w.uncorr));
      if (detect != w.detect) w.fail($sformatf("sts_detect %0b, expected %0b", detect, w.detect));
      if (cut != w.cut) w.fail($sformatf("sts_cut %0b, expected %0b", cut, w.cut));
      if (symbols != w.symbols)
        w.fail($sformatf("sts_symbols %0d, expected %0d", symbols, w.symbols));
      if (bits != w.bits) w.fail($sformatf("sts_bits %0d, expected %0d", bits, w.bits));
      if (erasures != w.erasures)
        w.fail($sformatf("sts_erasures %0d, expected %0d", erasures, w.erasures));

      // Counters follow the expected status
      shows = cycle + WORD_COUNT_DELAY;
      count(0, 1, shows);
      if (w.uncorr) count(2, 1, shows);
      else begin
        if (w.symbols > 0) count(1, 1, shows);
        count(3, w.symbols, shows);
        count(4, w.bits, shows);
        bin = (w.symbols < HIST_BINS) ? w.symbols : HIST_BINS - 1;
        if (HISTOGRAM_EN) count(6 + bin, 1, shows);
      end
      if (w.cut) count(5, 1, shows);
      retire();
    endfunction

    // No bad word passed as clean, judged on what the port delivered
    function void check_observed(acf_exp_word w);
      int n, e, f;
      int unsigned word[];
      n = w.code.n;
      if (w.obs_data.size() != w.k()) return;
      word = new[n];
      e = 0;
      f = 0;
      for (int p = 0; p < n; p++) begin
        int unsigned got, came;
        bit erased;
        got = get_sym(w.obs_data[p/LANES], p % LANES);
        came = get_sym(w.in_data[p/LANES], p % LANES);
        erased = ERASURE_EN && w.in_erase[p/LANES][p%LANES];
        word[p] = got;
        if (erased) f++;
        else if (got != came) e++;
      end
      if (!w.obs_poison && !w.obs_uncorr) begin
        if (!field.is_codeword(word, n, w.code.t)) w.fail("word passed as clean is not a codeword");
        if (2 * e + f > 2 * w.code.limit) w.fail("word corrected beyond the limit");
      end else begin
        foreach (w.obs_data[b])
        if (w.obs_data[b] != w.in_data[b]) begin
          w.fail("flagged word not bit-exact");
          break;
        end
      end
    endfunction

    function void retire();
      while (rx_words.size() > 0 && rx_words[0].status_seen && rx_words[0].ended &&
             rx_words[0].beats_out == rx_words[0].k()) begin
        acf_exp_word w;
        w = rx_words.pop_front();
        if (!w.detect && !w.cut) check_observed(w);
        if (w.failed) failed++;
        else passed++;
        if (keep_finished) finished.push_back(w);
      end
    endfunction

    //------------------------------------------------------------------
    // Transmit
    //------------------------------------------------------------------
    function void tx_input(bit valid, bit soc, beat_t data, longint cycle);
      if (!valid || !ENCODER_EN) return;
      if (soc) begin
        if (tx_in_word) tx_end_word(1, cycle - 1);
        if (tx_pending != null) begin
          tx_active  = tx_pending;
          tx_pending = null;
        end
        tx_in_word = 1;
        tx_cur = new(tx_seq, tx_active);
        tx_seq++;
        tx_cur.detect = 0;
        tx_words.push_back(tx_cur);
      end else if (!tx_in_word) begin
        return;
      end
      tx_cur.in_data.push_back(data);
      tx_cur.in_cycle.push_back(cycle);
      if (tx_cur.k() == tx_cur.beats_total) tx_end_word(0, cycle);
    endfunction

    function void tx_end_word(bit cut, longint end_cycle);
      acf_exp_word w;
      int unsigned msg[];
      int unsigned cw [];
      int n, t;
      w = tx_cur;
      tx_in_word = 0;
      w.ended = 1;
      w.cut = cut;
      w.end_cycle = end_cycle;
      w.virtual_start = end_cycle - w.k() + 1;
      if (cut) begin
        foreach (w.in_data[b]) w.out_data.push_back(w.in_data[b]);
        return;
      end
      n   = w.code.n;
      t   = w.code.t;
      msg = new[n - 2 * t];
      foreach (msg[p]) msg[p] = get_sym(w.in_data[p/LANES], p % LANES);
      model.encode(w.code, msg, cw);
      if (!field.is_codeword(cw, n, t)) w.fail("reference encoder returned a non-codeword");
      for (int b = 0; b < w.k(); b++) begin
        beat_t d;
        d = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          int p;
          p = b * LANES + lane;
          if (p < n) d[lane*SYM_W+:SYM_W] = cw[p][SYM_W-1:0];
        end
        w.out_data.push_back(d);
      end
    endfunction

    function void tx_output(bit valid, bit soc, beat_t data, bit cut, longint cycle);
      acf_exp_word w;
      longint expect_at;
      int b;

      if (!ENCODER_EN) begin
        if (valid || soc || cut || data != '0)
          acf_log::error("transmit outputs not low without the encoder");
        return;
      end

      w = (tx_words.size() > 0) ? tx_words[0] : null;
      expect_at = (w == null || !w.ended) ? -1 : w.virtual_start + ENC_LATENCY + w.beats_out;

      if (!valid) begin
        if (expect_at >= 0 && cycle >= expect_at && !w.late_reported) begin
          w.late_reported = 1;
          w.fail($sformatf("encoder beat %0d missing", w.beats_out));
        end
        return;
      end
      if (w == null) begin
        acf_log::error("encoder beat with no word expected");
        return;
      end
      b = w.beats_out;
      if (expect_at < 0)
        w.fail($sformatf("encoder beat %0d left before its input was complete", b));
      else if (cycle != expect_at && !w.late_reported)
        w.fail($sformatf("encoder beat %0d left in cycle %0d, due in %0d", b, cycle, expect_at));
      if (soc != (b == 0)) w.fail($sformatf("encoder beat %0d has soc %0b", b, soc));
      if (cut != w.cut) w.fail($sformatf("encoder beat %0d cut %0b", b, cut));
      if (b < w.out_data.size() && data != w.out_data[b])
        w.fail($sformatf("encoder beat %0d data differs", b));
      w.beats_out++;
      if (w.ended && w.beats_out == w.k()) begin
        void'(tx_words.pop_front());
        if (w.failed) tx_failed++;
        else tx_passed++;
        if (keep_finished) tx_finished.push_back(w);
      end
    endfunction

    //------------------------------------------------------------------
    // Registers
    //------------------------------------------------------------------
    function void count(int index, longint unsigned amount, longint shows);
      acf_count_event event_entry;
      if (amount == 0) return;
      event_entry.shows  = shows;
      event_entry.index  = index;
      event_entry.amount = amount;
      counter_events.push_back(event_entry);
    endfunction

    // Value held in a cycle
    function void settle(longint cycle);
      int i;
      i = 0;
      while (i < counter_events.size()) begin
        if (counter_events[i].shows <= cycle) begin
          counters[counter_events[i].index] += counter_events[i].amount;
          counter_events.delete(i);
        end else begin
          i++;
        end
      end
    endfunction

    function bit counter_index(bit [11:0] addr, output int index, output bit high);
      high = addr[2];
      if (addr >= REG_WORDS && addr < REG_FRAME_ERRS + 8) begin
        index = (addr - REG_WORDS) / 8;
        return 1;
      end
      if (addr >= REG_HIST && addr < REG_HIST + 8 * HIST_BINS) begin
        index = 6 + (addr - REG_HIST) / 8;
        return 1;
      end
      return 0;
    endfunction

    function bit [31:0] features();
      bit [31:0] f;
      f = '0;
      f[0] = ERASURE_EN;
      f[1] = ENCODER_EN;
      f[2] = DETECT_EN;
      f[3] = HISTOGRAM_EN;
      f[4] = FCR[0];
      f[15:8] = LANES[7:0];
      f[23:16] = T_MAX[7:0];
      f[31:24] = SYM_W[7:0];
      return f;
    endfunction

    function bit [31:0] strobe_merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
      for (int i = 0; i < 4; i++) if (strb[i]) old[i*8+:8] = wdata[i*8+:8];
      return old;
    endfunction

    // Access completion. The counters hold the value of the cycle before,
    // which is what a read returns.
    function void apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                             bit [31:0] rdata, bit slverr, longint cycle);
      bit [31:0] expect_data;
      bit expect_err;
      int index;
      bit high;

      expect_data = '0;
      expect_err  = 0;
      addr[1:0]   = 2'b00;
      if (counter_index(addr, index, high)) begin
        if (!write) begin
          counter_reads++;
          last_counter_read = cycle;
        end
        if (!high) begin
          capture = counters[index];
          expect_data = capture[31:0];
        end else begin
          expect_data = {16'h0, capture[47:32]};
        end
      end else begin
        case (addr)
          REG_ID: expect_data = ID_VALUE;
          REG_FEATURES: expect_data = features();
          REG_CTRL: expect_data = '0;
          REG_STATUS: expect_data = {29'h0, tx_pending != null, rx_pending != null, cfg_err};
          REG_RX_CODE: expect_data = rx_reg;
          REG_RX_ACTIVE: expect_data = code_to_reg(rx_active);
          REG_TX_CODE: expect_data = tx_reg;
          REG_TX_ACTIVE: expect_data = ENCODER_EN ? code_to_reg(tx_active) : '0;
          default: expect_err = 1;
        endcase
      end

      if (!write) begin
        if (slverr != expect_err)
          acf_log::error($sformatf("read 0x%03h pslverr %0b, expected %0b", addr, slverr, expect_err
                         ));
        if (rdata != expect_data)
          acf_log::error($sformatf(
                         "read 0x%03h returned 0x%08h, expected 0x%08h", addr, rdata, expect_data));
        return;
      end

      if (slverr != expect_err)
        acf_log::error($sformatf("write 0x%03h pslverr %0b, expected %0b", addr, slverr, expect_err
                       ));
      case (addr)
        // A clear completing in cycle w takes effect with the events of
        // cycle w + 1, so every increment that would show by w + 2 is lost.
        REG_CTRL:
        if (strb[0] && wdata[0]) begin
          settle(cycle + 2);
          foreach (counters[i]) counters[i] = 0;
        end
        REG_STATUS: if (strb[0] && wdata[0]) cfg_err = 0;
        REG_RX_CODE: begin
          bit [31:0] merged;
          acf_code c;
          merged = strobe_merge(rx_reg, wdata, strb);
          c = reg_to_code(merged);
          if (code_legal(c)) begin
            rx_reg = code_to_reg(c);
            rx_pending = c;
          end else begin
            cfg_err = 1;
          end
        end
        REG_TX_CODE: begin
          bit [31:0] merged;
          acf_code c;
          merged = strobe_merge(tx_reg, wdata, strb);
          c = make_code(int'(merged[9:0]), int'(merged[19:16]), 0, 0);
          if (c.t >= 1 && c.t <= T_MAX && c.n <= N_MAX && c.n > LANES * c.t) begin
            tx_reg = code_to_reg(c);
            tx_pending = c;
          end else begin
            cfg_err = 1;
          end
        end
        default: ;
      endcase
    endfunction

    function acf_code next_code();
      return (rx_pending != null) ? rx_pending : rx_active;
    endfunction

    function int pending_words();
      return rx_words.size() + tx_words.size();
    endfunction
  endclass

  // Drives receive words beat by beat on the falling edge
  class acf_rx_driver;
    virtual acf_rx_in_if vif;
    acf_rng rng;
    acf_scoreboard sb;

    function new(virtual acf_rx_in_if vif, acf_rng rng, acf_scoreboard sb);
      this.vif = vif;
      this.rng = rng;
      this.sb  = sb;
    endfunction

    function void junk();
      beat_t d;
      for (int i = 0; i < DATA_W; i += 32) d[i+:32] = rng.next();
      vif.valid = 0;
      vif.soc   = rng.chance(50);
      vif.data  = d;
      vif.erase = lanes_t'(rng.next());
    endfunction

    task idle(int cycles);
      repeat (cycles) begin
        @(negedge vif.clk);
        junk();
      end
    endtask

    task send_beat(bit soc, beat_t data, lanes_t erase);
      @(negedge vif.clk);
      vif.valid = 1;
      vif.soc   = soc;
      vif.data  = data;
      vif.erase = erase;
    endtask

    // Drop valid just after the edge that takes the last beat, so that a
    // caller busy elsewhere does not repeat it. A following send still lands
    // on the next edge.
    task release_after_edge();
      @(posedge vif.clk);
      #(RELEASE_DELAY);
      junk();
    endtask

    task send(acf_word w);
      sb.sent_queue.push_back(w);
      for (int b = 0; b < w.beats_to_send(); b++) begin
        idle(w.gap_before[b]);
        send_beat(b == 0, w.beat_data(b), w.beat_erase(b));
      end
      release_after_edge();
    endtask

    task stray(int beats);
      repeat (beats) begin
        beat_t d;
        for (int i = 0; i < DATA_W; i += 32) d[i+:32] = rng.next();
        send_beat(0, d, lanes_t'(rng.next()));
      end
      release_after_edge();
    endtask

    task finish();
      @(negedge vif.clk);
      junk();
    endtask
  endclass

  // Transmit stimulus in codeword framing
  class acf_tx_driver;
    virtual acf_tx_if vif;
    acf_rng rng;

    function new(virtual acf_tx_if vif, acf_rng rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    function void junk();
      vif.in_valid = 0;
      vif.in_soc   = rng.chance(50);
      for (int i = 0; i < DATA_W; i += 32) vif.in_data[i+:32] = rng.next();
    endfunction

    task idle(int cycles);
      repeat (cycles) begin
        @(negedge vif.clk);
        junk();
      end
    endtask

    // Random message symbols, random junk on parity and pad lanes
    task send(int n, int beats, int gap_percent = 0);
      for (int b = 0; b < beats; b++) begin
        if (gap_percent > 0 && rng.chance(gap_percent)) idle(rng.range(1, 3));
        @(negedge vif.clk);
        vif.in_valid = 1;
        vif.in_soc   = (b == 0);
        for (int i = 0; i < DATA_W; i += 32) vif.in_data[i+:32] = rng.next();
      end
      @(posedge vif.clk);
      #(RELEASE_DELAY);
      junk();
    endtask
  endclass

  // APB4 master: setup phase, then access until pready
  class acf_apb_master;
    virtual acf_apb_if vif;
    int max_wait;

    function new(virtual acf_apb_if vif);
      this.vif = vif;
      max_wait = 16;
    endfunction

    function void release_bus();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.pprot = 0;
    endfunction

    // With at_once set, the setup phase starts on the current falling edge
    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit slverr, input bit at_once = 0);
      int waits;
      if (!at_once) @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'b010;
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > max_wait) begin
          acf_log::error($sformatf("APB access to 0x%03h never completed", addr));
          break;
        end
      end
      if (waits != 1)
        acf_log::error($sformatf(
                       "APB access to 0x%03h took %0d wait states, expected 1", addr, waits));
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      release_bus();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit slverr;
      access (1, addr, data, strb, rdata, slverr);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      access (0, addr, '0, 4'h0, data, slverr);
    endtask
  endclass

  // Samples every port once per cycle in a fixed order
  class acf_monitor;
    virtual acf_rx_in_if rx_in;
    virtual acf_rx_out_if rx_out;
    virtual acf_tx_if tx;
    virtual acf_apb_if apb;
    acf_scoreboard sb;
    bit rst_n;
    int cycles_since_reset;

    function new(virtual acf_rx_in_if rx_in, virtual acf_rx_out_if rx_out, virtual acf_tx_if tx,
                 virtual acf_apb_if apb, acf_scoreboard sb);
      this.rx_in = rx_in;
      this.rx_out = rx_out;
      this.tx = tx;
      this.apb = apb;
      this.sb = sb;
      cycles_since_reset = 0;
    endfunction

    function bit outputs_low();
      return rx_out.valid === 1'b0 && rx_out.soc === 1'b0 && rx_out.poison === 1'b0 && rx_out.sts_valid === 1'b0 &&
          tx.out_valid === 1'b0 && tx.out_soc === 1'b0 && tx.out_cut === 1'b0 && apb.pready === 1'b0;
    endfunction

    function bit known();
      return !$isunknown({rx_out.valid, rx_out.sts_valid, tx.out_valid, apb.pready});
    endfunction

    // One cycle; in_reset is the reset input as sampled at this edge
    function void sample (bit in_reset, longint cycle);
      acf_log::cycle = cycle;
      if (in_reset) begin
        if (!outputs_low()) acf_log::error("outputs not low during reset");
        sb.reset();
        cycles_since_reset = 0;
        return;
      end
      cycles_since_reset++;
      if (cycles_since_reset == 1 && !outputs_low())
        acf_log::error("outputs not low in the first cycle after reset");
      if (!known()) acf_log::error("control output unknown");

      sb.settle(cycle - 1);
      sb.rx_input(rx_in.valid, rx_in.soc, rx_in.data, rx_in.erase, cycle);
      sb.tx_input(tx.in_valid, tx.in_soc, tx.in_data, cycle);
      if (apb.psel && apb.penable && apb.pready) begin
        if (apb.pwrite && apb.paddr == REG_RX_CODE && rx_in.valid && rx_in.soc)
          sb.same_cycle_writes++;
        sb.apb_access(apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb, apb.prdata, apb.pslverr, cycle);
      end
      sb.rx_output(rx_out.valid, rx_out.soc, rx_out.data, rx_out.poison, cycle);
      sb.rx_status(rx_out.sts_valid, rx_out.sts_uncorr, rx_out.sts_detect, rx_out.sts_cut,
                   int'(rx_out.sts_symbols), int'(rx_out.sts_bits), int'(rx_out.sts_erasures),
                   cycle);
      sb.tx_output(tx.out_valid, tx.out_soc, tx.out_data, tx.out_cut, cycle);
    endfunction
  endclass

  // Testbench environment handed to every test
  class acf_env;
    virtual acf_rx_in_if rx_in_vif;
    virtual acf_rx_out_if rx_out_vif;
    virtual acf_tx_if tx_vif;
    virtual acf_apb_if apb_vif;

    acf_rng rng;
    acf_gf gf;
    acf_rs_model model;
    acf_channel channel;
    acf_scoreboard sb;
    acf_rx_driver rx;
    acf_tx_driver txd;
    acf_apb_master apb;
    acf_monitor mon;
    int unsigned seed;
    int words;
    longint cycle;

    function new(virtual acf_rx_in_if rx_in_vif, virtual acf_rx_out_if rx_out_vif,
                 virtual acf_tx_if tx_vif, virtual acf_apb_if apb_vif, int unsigned seed,
                 int words);
      this.rx_in_vif = rx_in_vif;
      this.rx_out_vif = rx_out_vif;
      this.tx_vif = tx_vif;
      this.apb_vif = apb_vif;
      this.seed = seed;
      this.words = words;
      rng = new(seed);
      gf = new(SYM_W, FIELD_POLY);
      model = new(gf, FCR, LANES);
      channel = new(rng, model);
      sb = new(model);
      rx = new(rx_in_vif, rng, sb);
      txd = new(tx_vif, rng);
      apb = new(apb_vif);
      mon = new(rx_in_vif, rx_out_vif, tx_vif, apb_vif, sb);
      cycle = 0;
    endfunction

    task wait_cycles(int n);
      repeat (n) @(negedge rx_in_vif.clk);
    endtask

    // Code takes effect at the next SOC
    task set_code(acf_code c);
      apb.write(REG_RX_CODE, code_to_reg(c));
    endtask

    task set_tx_code(int n, int t);
      apb.write(REG_TX_CODE, code_to_reg(make_code(n, t, 0, 0)));
    endtask

    // Waits until every started word has left, or reports what is stuck
    task drain(int extra = 0);
      int budget;
      rx.finish();
      budget = LATENCY + 4 * B_MAX + 64 + extra;
      while (sb.pending_words() > 0 && budget > 0) begin
        @(negedge rx_in_vif.clk);
        budget--;
      end
      wait_cycles(8);
      foreach (sb.rx_words[i]) begin
        sb.rx_words[i].fail($sformatf(
                            "never completed: %0d of %0d beats out, status %0b",
                            sb.rx_words[i].beats_out,
                            sb.rx_words[i].k(),
                            sb.rx_words[i].status_seen
                            ));
        sb.failed++;
      end
      foreach (sb.tx_words[i]) begin
        sb.tx_words[i].fail("encoder word never completed");
        sb.tx_failed++;
      end
      sb.rx_words.delete();
      sb.tx_words.delete();
    endtask

    task read_check(bit [11:0] addr);
      bit [31:0] data;
      apb.read(addr, data);
    endtask

    task read_counters();
      for (int i = 0; i < 6; i++) begin
        read_check(REG_WORDS + 8 * i);
        read_check(REG_WORDS + 8 * i + 4);
      end
      for (int i = 0; i < HIST_BINS; i++) begin
        read_check(REG_HIST + 8 * i);
        read_check(REG_HIST + 8 * i + 4);
      end
    endtask

    task read_config();
      read_check(REG_ID);
      read_check(REG_FEATURES);
      read_check(REG_STATUS);
      read_check(REG_RX_CODE);
      read_check(REG_RX_ACTIVE);
      read_check(REG_TX_CODE);
      read_check(REG_TX_ACTIVE);
    endtask
  endclass

endpackage
