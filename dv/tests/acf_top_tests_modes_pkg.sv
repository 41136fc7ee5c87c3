// Top-level tests for erasures, detect-only mode and the encoder

package acf_top_tests_modes_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_top_tests_pkg::*;

  // Outcome predicted from the decoding radius alone
  localparam int OUTCOME_FREE = 0;
  localparam int OUTCOME_CORRECTED = 1;
  localparam int OUTCOME_FLAGGED = 2;

  class acf_modes_test extends acf_test;
    // Port activity seen by the test itself
    longint sts_cycles[$];
    longint tx_cycles[$];
    bit tx_socs[$];
    bit tx_cuts[$];
    beat_t tx_data[$];

    // Words as the scoreboard opened them, in input order
    acf_exp_word rx_sent[$];
    acf_exp_word tx_sent[$];

    // Stimulus kept for rule checks
    acf_word rule_words[$];
    acf_exp_word rule_seen[$];
    int rule_outcomes[$];

    int checks_passed;
    int checks_failed;

    function new(acf_env env, string name, int default_words);
      super.new(env, name, default_words);
      checks_passed = 0;
      checks_failed = 0;
    endfunction

    function void check(bit condition, string msg);
      if (condition) checks_passed++;
      else begin
        checks_failed++;
        acf_log::error({name, ": ", msg});
      end
    endfunction

    function void print_checks();
      $display("%s: %0d rule checks passed, %0d failed", name, checks_passed, checks_failed);
      if (checks_passed + checks_failed == 0) acf_log::error({name, ": no rule was checked"});
    endfunction

    // Read the ports at the edge but the cycle number just after it, because the
    // testbench monitor sets that number in the same time step.
    task watch();
      fork
        forever begin
          bit sts, valid, soc, cut;
          beat_t data;
          @(posedge env.rx_in_vif.clk);
          sts   = env.rx_out_vif.sts_valid === 1'b1;
          valid = env.tx_vif.out_valid === 1'b1;
          soc   = env.tx_vif.out_soc === 1'b1;
          cut   = env.tx_vif.out_cut === 1'b1;
          data  = env.tx_vif.out_data;
          #(RELEASE_DELAY);
          if (env.rx_in_vif.rst_n === 1'b1) begin
            if (sts) sts_cycles.push_back(acf_log::cycle);
            if (valid) begin
              tx_cycles.push_back(acf_log::cycle);
              tx_socs.push_back(soc);
              tx_cuts.push_back(cut);
              tx_data.push_back(data);
            end
          end
        end
      join_none
    endtask

    //------------------------------------------------------------------
    // Receive stimulus
    //------------------------------------------------------------------
    task send_rx(acf_word w);
      env.rx.send(w);
      rx_sent.push_back(env.sb.rx_cur);
    endtask

    task send_rule(acf_word w);
      w.count();
      send_rx(w);
      rule_words.push_back(w);
      rule_seen.push_back(rx_sent[$]);
      rule_outcomes.push_back(outcome(w));
    endtask

    // Switch the code while the word streams, after its SOC has passed
    task send_then_switch(acf_word w, acf_code next);
      fork
        send_rx(w);
        begin
          env.wait_cycles(2);
          env.set_code(next);
        end
      join
    endtask

    function void erase_at(acf_word w, int p, bit on_correct);
      env.channel.touched[p] = 1;
      w.erased[p] = 1;
      if (!on_correct) w.rx[p] = env.rng.symbol();
    endfunction

    // First and last symbols, then parity, then anywhere
    function void erase_edges(acf_word w, int f, bit on_correct);
      int n, parity;
      n = w.code.n;
      parity = 2 * w.code.t;
      if (f >= 1) erase_at(w, 0, on_correct);
      if (f >= 2) erase_at(w, n - 1, on_correct);
      for (int i = 2; i < f; i++) begin
        int p;
        if (i < parity) p = env.channel.free_position(w, n - parity, n - 1);
        else p = env.channel.free_position(w, 0, n - 1);
        erase_at(w, p, on_correct);
      end
    endfunction

    // All erasures inside one full beat
    function void erase_one_beat(acf_word w, int f, bit on_correct);
      int beat, lo;
      beat = env.rng.range(0, w.code.n / LANES - 1);
      lo   = beat * LANES;
      repeat (f) erase_at(w, env.channel.free_position(w, lo, lo + LANES - 1), on_correct);
    endfunction

    // Over the beats actually sent
    function int marked_erasures(acf_word w);
      int f;
      f = 0;
      foreach (w.erased[p]) if (w.erased[p] && p < w.beats_to_send() * LANES) f++;
      return f;
    endfunction

    function int changed_symbols(acf_word w);
      int changed;
      changed = 0;
      foreach (w.rx[p]) if (w.rx[p] != w.sent[p]) changed++;
      return changed;
    endfunction

    // Interface specification, Decoding outcome. Without erasure decoding
    // a marked symbol counts as an error when it is wrong.
    function int outcome(acf_word w);
      int e, f;
      acf_code c;
      c = w.code;
      e = 0;
      f = 0;
      foreach (w.rx[p]) begin
        if (ERASURE_EN && w.erased[p]) f++;
        else if (w.rx[p] != w.sent[p]) e++;
      end
      if (c.detect) return OUTCOME_FREE;
      if (w.cut_beats > 0 && w.cut_beats < w.beats()) return OUTCOME_FLAGGED;
      if (f > 2 * c.t) return OUTCOME_FLAGGED;
      if (2 * e + f <= 2 * c.limit) return OUTCOME_CORRECTED;
      if (f > 2 * c.limit) return OUTCOME_FLAGGED;
      return OUTCOME_FREE;
    endfunction

    // Pad lanes leave as they came in
    function bit sent_codeword_out(acf_word w, acf_exp_word x);
      for (int b = 0; b < x.k(); b++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int p;
          int unsigned expected;
          p = b * LANES + lane;
          expected = (p < w.code.n) ? w.sent[p] : get_sym(x.in_data[b], lane);
          if (get_sym(x.obs_data[b], lane) != expected) return 0;
        end
      end
      return 1;
    endfunction

    function bit bit_exact(acf_exp_word x);
      foreach (x.obs_data[b]) if (x.obs_data[b] != x.in_data[b]) return 0;
      return 1;
    endfunction

    function void check_rule_words();
      int corrected, flagged, free;
      corrected = 0;
      flagged = 0;
      free = 0;
      foreach (rule_words[i]) begin
        acf_word w;
        acf_exp_word x;
        int f;
        string what;
        w = rule_words[i];
        x = rule_seen[i];
        what = $sformatf("word %0d (%s, %s)", i, code_str(w.code), w.pattern);
        if (x == null) begin
          check(0, {what, ": never reached the scoreboard"});
          continue;
        end
        check(!x.failed, {what, ": scoreboard mismatch"});
        check(x.status_seen && x.obs_data.size() == x.k(), {what, ": incomplete"});
        if (!x.status_seen || x.obs_data.size() != x.k()) continue;
        f = marked_erasures(w);
        if (f > ERASURE_SAT) f = ERASURE_SAT;
        check(x.erasures == (ERASURE_EN ? f : 0), $sformatf(
              "%s: %0d erasures expected in the status, scoreboard has %0d", what, f, x.erasures));
        case (rule_outcomes[i])
          OUTCOME_CORRECTED: begin
            corrected++;
            check(!x.obs_uncorr && !x.obs_poison, {what, ": not corrected"});
            check(sent_codeword_out(w, x), {what, ": output is not the sent codeword"});
            check(x.symbols == changed_symbols(w), $sformatf(
                  "%s: %0d symbols changed, %0d expected", what, x.symbols, changed_symbols(w)));
          end
          OUTCOME_FLAGGED: begin
            flagged++;
            check(x.obs_uncorr && x.obs_poison, {what, ": not flagged and poisoned"});
            check(bit_exact(x), {what, ": flagged word not bit-exact"});
          end
          default: free++;
        endcase
      end
      $display("%s: %0d words must correct, %0d must be flagged, %0d left to the model", name,
               corrected, flagged, free);
    endfunction

    //------------------------------------------------------------------
    // Transmit stimulus
    //------------------------------------------------------------------
    function void random_message(int n, int t, ref int unsigned msg[]);
      msg = new[n - 2 * t];
      foreach (msg[p]) msg[p] = env.rng.symbol();
    endfunction

    // Message on its lanes, junk on parity and pad lanes. A beats value
    // below the word length leaves the word open for the next SOC to cut.
    task send_tx(int n, int t, int unsigned msg[], int gap_before[], int beats);
      for (int b = 0; b < beats; b++) begin
        beat_t d;
        if (b < gap_before.size()) env.txd.idle(gap_before[b]);
        for (int i = 0; i < DATA_W; i += 32) d[i+:32] = env.rng.next();
        for (int lane = 0; lane < LANES; lane++) begin
          int p;
          p = b * LANES + lane;
          if (p < n - 2 * t) d[lane*SYM_W+:SYM_W] = msg[p][SYM_W-1:0];
        end
        @(negedge env.tx_vif.clk);
        env.tx_vif.in_valid = 1;
        env.tx_vif.in_soc   = (b == 0);
        env.tx_vif.in_data  = d;
      end
      @(posedge env.tx_vif.clk);
      #(RELEASE_DELAY);
      env.txd.junk();
      if (ENCODER_EN) begin
        tx_sent.push_back(env.sb.tx_cur);
        check(env.sb.tx_cur != null && env.sb.tx_cur.code.n == n && env.sb.tx_cur.code.t == t,
              $sformatf("encoder word sent for n=%0d t=%0d runs under another code", n, t));
      end
    endtask

    task send_tx_random(int n, int t, int gap_percent = 0, int beats = 0);
      int unsigned msg[];
      int gaps[];
      random_message(n, t, msg);
      gaps = new[beats_of(n)];
      foreach (gaps[b]) gaps[b] = (b > 0 && env.rng.chance(gap_percent)) ? env.rng.range(1, 4) : 0;
      send_tx(n, t, msg, gaps, beats > 0 ? beats : beats_of(n));
    endtask

    task send_tx_stray(int beats);
      repeat (beats) begin
        @(negedge env.tx_vif.clk);
        env.tx_vif.in_valid = 1;
        env.tx_vif.in_soc   = 0;
        for (int i = 0; i < DATA_W; i += 32) env.tx_vif.in_data[i+:32] = env.rng.next();
      end
      @(posedge env.tx_vif.clk);
      #(RELEASE_DELAY);
      env.txd.junk();
    endtask

    // Every beat at V + ENC_LATENCY + b, pad lanes zero, message unchanged
    function void check_tx_beats();
      int index, lo, hi;
      index = 0;
      lo = 1 << 30;
      hi = -1;
      foreach (tx_sent[i]) begin
        acf_exp_word w;
        int n, k_msg;
        w = tx_sent[i];
        n = w.code.n;
        k_msg = n - 2 * w.code.t;
        for (int b = 0; b < w.k(); b++) begin
          int latency;
          if (index >= tx_cycles.size()) begin
            check(0, $sformatf("encoder word %0d beat %0d never left", i, b));
            continue;
          end
          latency = int'(tx_cycles[index] - w.virtual_start - b);
          if (latency < lo) lo = latency;
          if (latency > hi) hi = latency;
          check(latency == ENC_LATENCY, $sformatf(
                "encoder word %0d beat %0d left %0d cycles after V + b", i, b, latency));
          check(tx_socs[index] == (b == 0), $sformatf("encoder word %0d beat %0d soc", i, b));
          check(tx_cuts[index] == w.cut, $sformatf("encoder word %0d beat %0d cut flag", i, b));
          if (w.cut) begin
            check(tx_data[index] == w.in_data[b], $sformatf(
                  "cut encoder word %0d beat %0d not as received", i, b));
          end else begin
            int pad_bad, message_bad;
            pad_bad = 0;
            message_bad = 0;
            for (int lane = 0; lane < LANES; lane++) begin
              int p;
              p = b * LANES + lane;
              if (p >= n && get_sym(tx_data[index], lane) != 0) pad_bad++;
              if (p < k_msg && get_sym(tx_data[index], lane) != get_sym(w.in_data[b], lane))
                message_bad++;
            end
            check(pad_bad == 0, $sformatf(
                  "encoder word %0d beat %0d: %0d pad lanes not zero", i, b, pad_bad));
            check(message_bad == 0, $sformatf(
                  "encoder word %0d beat %0d: %0d message symbols changed", i, b, message_bad));
          end
          index++;
        end
      end
      check(index == tx_cycles.size(), $sformatf(
            "%0d encoder beats seen, %0d expected", tx_cycles.size(), index));
      $display("encoder latency V + b to output beat: min %0d max %0d over %0d beats", lo, hi,
               index);
    endfunction

    virtual function longint cycle_budget();
      return 400000 + longint'(words) * 20000;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Use case 4: lane erasures
  //--------------------------------------------------------------------
  class test_modes_uc4_erasures extends acf_modes_test;
    function new(acf_env env);
      super.new(env, "modes_uc4_erasures", 4);
    endfunction

    task word_with(acf_code c, int e, int f, int placement, bit on_correct, bit pad_flags = 0);
      acf_word w;
      string   where;
      w = env.channel.new_word(c);
      case (placement)
        1: begin
          erase_edges(w, f, on_correct);
          where = "edges";
        end
        2: begin
          erase_one_beat(w, f, on_correct);
          where = "one_beat";
        end
        default: begin
          env.channel.erasures(w, f, on_correct);
          where = "random";
        end
      endcase
      env.channel.random_errors(w, e);
      if (pad_flags) w.pad_erase = '1;
      w.pattern = $sformatf(
          "e=%0d f=%0d %s%s%s",
          e,
          f,
          where,
          on_correct ? " on_correct" : "",
          pad_flags ? " pad_flags" : ""
      );
      send_rule(w);
    endtask

    virtual task run();
      acf_code c;
      acf_code shortened[$];
      c = default_code();
      env.wait_cycles(2);

      // f from 0 to 2t with e = (2t - f) / 2
      for (int f = 0; f <= 2 * c.t; f++)
        for (int i = 0; i < words; i++)
          word_with(c, (2 * c.t - f) / 2, f, (f <= LANES) ? i % 3 : 0, i % 4 == 3);

      // Erasures on correct symbols
      repeat (4 * words) begin
        int f;
        f = env.rng.range(1, 2 * c.t);
        word_with(c, env.rng.range(0, (2 * c.t - f) / 2), f, env.rng.range(0, 2), 1);
      end

      // Past 2t erasures
      for (int f = 2 * c.t + 1; f <= 2 * c.t + 2; f++)
        for (int i = 0; i < words; i++) word_with(c, 0, f, i % 3, i % 2);
      word_with(c, 3, 40, 0, 0);
      word_with(c, 0, LANES, 2, 1);
      word_with(c, 0, N_MAX, 0, 1);

      // Cut words, input gaps and stray beats carrying erasure flags
      for (int j = 0; j < words; j++) begin
        acf_word w;
        w = env.channel.new_word(c);
        env.channel.erasures(w, env.rng.range(1, 2 * c.t + 2), j % 2);
        w.cut_beats = env.rng.range(1, w.beats() - 1);
        w.pattern   = "cut with erasures";
        send_rule(w);
        w = env.channel.new_word(c);
        env.channel.erasures(w, 2 * c.t - 4, 0);
        env.channel.random_errors(w, 2);
        env.channel.gaps(w, 40, 4);
        w.pattern = "gaps with erasures";
        send_rule(w);
        env.rx.stray(env.rng.range(1, 2));
      end

      // Pad lanes flagged on shortened codes
      shortened.push_back(make_code(528, 7, 7));
      shortened.push_back(make_code(100, 3, 3));
      shortened.push_back(make_code(40, 1, 1));
      shortened.push_back(make_code(301, 9, 9));
      foreach (shortened[i]) begin
        acf_code s;
        s = shortened[i];
        env.set_code(s);
        for (int j = 0; j < words; j++) begin
          word_with(s, 0, 2 * s.t, j % 2, j % 2, 1);
          word_with(s, 1, 2 * s.t - 2, 0, 0, 1);
        end
        word_with(s, 0, 2 * s.t + 1, 0, 1, 1);
      end

      // Past 2t for smaller t
      env.set_code(make_code(200, 5, 5));
      for (int j = 0; j < words; j++) begin
        word_with(make_code(200, 5, 5), 0, 11, 0, j % 2);
        word_with(make_code(200, 5, 5), 0, 12, 1, 1);
      end

      // Limit below t
      c = make_code(300, 8, 5);
      env.set_code(c);
      for (int j = 0; j < words; j++) begin
        word_with(c, 0, 10, 0, 0);
        word_with(c, 1, 8, 1, 0);
        word_with(c, 3, 4, 0, 1);
        for (int f = 11; f <= 16; f++) word_with(c, 0, f, j % 3, 1);
        word_with(c, 3, 6, 0, 0);
      end
      c = make_code(200, 4, 0);
      env.set_code(c);
      for (int j = 0; j < words; j++) begin
        word_with(c, 0, 0, 0, 0);
        word_with(c, 0, 1, 0, 1);
        word_with(c, 0, 8, 2, 1);
      end

      env.drain();
      env.read_counters();
      check_rule_words();
      print_checks();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Use case 5: detect-only mode
  //--------------------------------------------------------------------
  class test_uc5_detect extends acf_modes_test;
    function new(acf_env env, string name = "uc5_detect", int default_words = 3);
      super.new(env, name, default_words);
    endfunction

    // Without detect-only mode the code is illegal and changes nothing
    task illegal_detect();
      bit [31:0] data;
      acf_code c;
      env.apb.read(REG_STATUS, data);
      check(data[0] == 0, "CFG_ERR set before the test");
      env.apb.write(REG_RX_CODE, 32'h8000_0000, 4'b1000);
      env.apb.read(REG_STATUS, data);
      check(data[0] == 1, "DETECT through the byte strobe did not set CFG_ERR");
      env.apb.write(REG_STATUS, 32'h1);
      env.set_code(make_code(N_MAX, T_MAX, T_MAX, 1));
      env.apb.read(REG_STATUS, data);
      check(data[0] == 1, "detect-only code did not set CFG_ERR");
      check(data[1] == 0, "detect-only code left a pending code");
      env.apb.read(REG_RX_CODE, data);
      check(data == code_to_reg(default_code()), $sformatf("RX_CODE reads 0x%08h", data));
      c = default_code();
      for (int i = 0; i < 2 * words; i++) begin
        acf_word w;
        w = env.channel.new_word(c);
        env.channel.random_errors(w, i % (T_MAX + 1));
        send_rx(w);
      end
      env.drain();
      env.apb.read(REG_RX_ACTIVE, data);
      check(data == code_to_reg(default_code()), $sformatf("RX_ACTIVE reads 0x%08h", data));
      foreach (rx_sent[i]) begin
        check(!rx_sent[i].detect && !rx_sent[i].failed, $sformatf("word %0d", i));
        check(!rx_sent[i].obs_uncorr, $sformatf("word %0d not corrected", i));
      end
      env.apb.write(REG_STATUS, 32'h1);
      env.read_config();
    endtask

    // Word with e symbol errors (parity only when asked)
    function acf_word detect_word(acf_code c, int e, bit parity_only = 0, int gap_percent = 0);
      acf_word w;
      w = env.channel.new_word(c);
      if (parity_only) env.channel.random_errors(w, e, c.n - 2 * c.t, c.n - 1);
      else env.channel.random_errors(w, e);
      if (ERASURE_EN && env.rng.chance(30)) env.channel.erasures(w, env.rng.range(1, 4), 1);
      if (gap_percent > 0) env.channel.gaps(w, gap_percent, 3);
      w.pattern = $sformatf("detect e=%0d%s", e, parity_only ? " parity" : "");
      w.count();
      return w;
    endfunction

    // Up to 2t symbol errors always leave a non-zero syndrome
    function void check_detect_status(acf_word w, acf_exp_word x);
      int e;
      e = changed_symbols(w);
      check(x.detect && !x.obs_poison && !x.failed, $sformatf("detect word %0d", x.seq));
      if (e <= 2 * w.code.t)
        check(x.obs_uncorr == (e > 0), $sformatf(
              "detect word %0d with %0d errors: uncorr %0b", x.seq, e, x.obs_uncorr));
      check(x.status_seen && bit_exact(x), $sformatf("detect word %0d not passed as received", x.seq
            ));
    endfunction

    function int status_index(acf_exp_word x);
      foreach (rx_sent[i]) if (rx_sent[i] == x) return i;
      return -1;
    endfunction

    // Data delay of every beat and status delay after the last beat
    function void delays(acf_exp_word x, output int data_lo, output int data_hi,
                         output int status_delay);
      int i;
      data_lo = 1 << 30;
      data_hi = -1;
      foreach (x.out_cycle[b]) begin
        int d;
        d = int'(x.out_cycle[b] - x.in_cycle[b]);
        if (d < data_lo) data_lo = d;
        if (d > data_hi) data_hi = d;
      end
      i = status_index(x);
      status_delay = -1;
      if (i >= 0 && i < sts_cycles.size() && x.out_cycle.size() > 0)
        status_delay = int'(sts_cycles[i] - x.out_cycle[x.out_cycle.size()-1]);
    endfunction

    // Latest status of a detect-only word: its last output beat, one cycle
    // after the previous status, and D_BYPASS after a cutting SOC
    function longint detect_status_due(int i);
      acf_exp_word x;
      longint due;
      x   = rx_sent[i];
      due = x.out_cycle[x.k()-1];
      if (i > 0 && i - 1 < sts_cycles.size() && sts_cycles[i-1] + 1 > due)
        due = sts_cycles[i-1] + 1;
      if (x.cut && i + 1 < rx_sent.size() && rx_sent[i+1].in_cycle[0] + D_BYPASS > due)
        due = rx_sent[i+1].in_cycle[0] + D_BYPASS;
      return due;
    endfunction

    // Status after the last input beat, or after the cutting SOC
    function int input_status_delay(int i);
      acf_exp_word x;
      x = rx_sent[i];
      if (i >= sts_cycles.size() || x.k() == 0) return -1;
      if (x.cut) begin
        if (i + 1 >= rx_sent.size()) return -1;
        return int'(sts_cycles[i] - rx_sent[i+1].in_cycle[0]);
      end
      return int'(sts_cycles[i] - x.in_cycle[x.k()-1]);
    endfunction

    function void check_detect_status_time(int i, string what);
      acf_exp_word x;
      x = rx_sent[i];
      if (i >= sts_cycles.size() || x.out_cycle.size() != x.k() || x.k() == 0) begin
        check(0, {what, ": no status or missing beats"});
        return;
      end
      check(sts_cycles[i] <= detect_status_due(i), $sformatf(
            "%s: status in cycle %0d, due by %0d", what, sts_cycles[i], detect_status_due(i)));
    endfunction

    // Worst status delay after the last input beat of drained words
    int drained_status_hi = -1;
    int drained_status_words = 0;

    function void drained_status(int i, string what);
      int s;
      s = input_status_delay(i);
      check(s >= 0 && s <= D_BYPASS, $sformatf(
            "%s: status %0d cycles after the last input beat%s",
            what,
            s,
            rx_sent[i].cut ? " (cutting SOC)" : ""
            ));
      if (s > drained_status_hi) drained_status_hi = s;
      drained_status_words++;
    endfunction

    function void report_drained_status();
      $display(
          "detect-only status once drained: at most %0d cycles after the last input beat or cutting SOC (%0d words, limit %0d)",
          drained_status_hi, drained_status_words, D_BYPASS);
      check(drained_status_words > 0, "no drained detect-only word was measured");
    endfunction

    // Drained detect words: every beat and the status at D_BYPASS
    function void check_drained(acf_exp_word xs[$], acf_word ws[$]);
      int lo, hi, status_hi;
      lo = 1 << 30;
      hi = -1;
      status_hi = -1;
      foreach (xs[i]) begin
        int d_lo, d_hi, s, index;
        delays(xs[i], d_lo, d_hi, s);
        index = status_index(xs[i]);
        check(d_lo == D_BYPASS && d_hi == D_BYPASS, $sformatf(
              "drained detect word %0d: beat delay %0d..%0d", xs[i].seq, d_lo, d_hi));
        check_detect_status_time(index, $sformatf("drained detect word %0d", xs[i].seq));
        drained_status(index, $sformatf("drained detect word %0d", xs[i].seq));
        check_detect_status(ws[i], xs[i]);
        if (d_lo < lo) lo = d_lo;
        if (d_hi > hi) hi = d_hi;
        if (s > status_hi) status_hi = s;
      end
      $display(
          "detect-only, drained: data delay %0d..%0d cycles, status at most %0d cycles after the last output beat (%0d words)",
          lo, hi, status_hi, xs.size());
    endfunction

    virtual task run();
      acf_code detect_codes[$];
      acf_code plan[$];
      acf_word ws[$];
      acf_exp_word xs[$];
      int first;

      watch();
      env.wait_cycles(2);
      if (!DETECT_EN) begin
        illegal_detect();
        print_checks();
        return;
      end

      // Drained output, assorted content and codes
      detect_codes.push_back(make_code(544, 15, 15, 1));
      detect_codes.push_back(make_code(528, 7, 7, 1));
      detect_codes.push_back(make_code(100, 3, 2, 1));
      detect_codes.push_back(make_code(33, 1, 0, 1));
      foreach (detect_codes[i]) begin
        acf_code c;
        int errors[$];
        c = detect_codes[i];
        errors = '{0, 1, c.t, 2 * c.t, 2 * c.t + 5};

        // The first switch sets DETECT alone through the top byte strobe
        if (i == 0) begin
          bit [31:0] data;
          env.apb.write(REG_RX_CODE, code_to_reg(c), 4'b1000);
          env.apb.read(REG_RX_CODE, data);
          check(data == code_to_reg(c), $sformatf(
                "RX_CODE reads 0x%08h after the strobe write", data));
        end else begin
          env.set_code(c);
        end
        env.read_config();
        env.drain();
        for (int j = 0; j < words; j++) begin
          foreach (errors[k]) begin
            ws.push_back(detect_word(c, errors[k], 0, (j == 1) ? 30 : 0));
            send_rx(ws[$]);
            xs.push_back(rx_sent[$]);
          end
          ws.push_back(detect_word(c, 1, 1));
          send_rx(ws[$]);
          xs.push_back(rx_sent[$]);
        end
      end
      env.drain();
      check_drained(xs, ws);

      // Correct mode into detect-only under continuous traffic, back to
      // correct mode, then single idle cycles bring the delay down
      plan = '{};
      repeat (3) plan.push_back(default_code());
      repeat (4) plan.push_back(make_code(544, 15, 15, 1));
      plan.push_back(default_code());
      repeat (8) plan.push_back(make_code(544, 15, 15, 1));
      plan.push_back(default_code());
      env.set_code(plan[0]);
      env.drain();
      first = rx_sent.size();
      ws.delete();
      foreach (plan[i]) begin
        acf_word w;
        w = env.channel.new_word(env.sb.next_code());
        env.channel.random_errors(w, env.rng.range(0, 3));
        if (i >= 8 && i < 16) foreach (w.gap_before[b]) w.gap_before[b] = 1;
        w.pattern = "switch";
        w.count();
        ws.push_back(w);
        if (i + 1 < plan.size() && !same_code(plan[i+1], env.sb.next_code()))
          send_then_switch(w, plan[i+1]);
        else send_rx(w);
      end
      env.drain();
      check_switch(first, plan, ws);
      short_words_behind(make_code(LANES + 1, 1, 1, 1), 40 * words);
      short_words_behind(make_code(2 * LANES + 1, 2, 1, 1), 20 * words);
      random_mix(8 * words);
      env.read_counters();
      check(sts_cycles.size() == rx_sent.size(), $sformatf(
            "%0d statuses for %0d words", sts_cycles.size(), rx_sent.size()));
      report_drained_status();
      print_checks();
    endtask

    // Many short detect-only words queue behind one correct-mode word
    task short_words_behind(acf_code c, int count);
      int first, delay_hi;
      env.set_code(default_code());
      env.drain();
      first = rx_sent.size();
      send_then_switch(env.channel.new_word(default_code()), c);
      for (int i = 0; i < count; i++) begin
        acf_word w;
        w = env.channel.new_word(c);
        env.channel.random_errors(w, env.rng.range(0, 2));
        w.pattern = "short";
        w.count();
        send_rx(w);
      end
      send_then_switch(env.channel.new_word(c), default_code());
      send_rx(env.channel.new_word(default_code()));
      env.drain();
      delay_hi = 0;
      for (int i = first + 1; i < rx_sent.size() - 1; i++) begin
        acf_exp_word x;
        x = rx_sent[i];
        check(x.detect && x.status_seen && x.out_cycle.size() == x.k() && !x.failed, $sformatf(
              "short detect word %0d lost or mismatched", i - first));
        if (x.out_cycle.size() > 0 && x.out_cycle[0] - x.in_cycle[0] > delay_hi)
          delay_hi = int'(x.out_cycle[0] - x.in_cycle[0]);
      end
      check(delay_hi > D_BYPASS, "short detect words were never held back");
      $display(
          "%0d short detect-only words (%s) behind a correct-mode word: delay up to %0d cycles",
          count, code_str(c), delay_hi);
    endtask

    function acf_code mixed_code();
      int t, n;
      t = env.rng.range(1, T_MAX);
      n = env.rng.chance(50) ? N_MAX : env.rng.range(LANES * t + 1, N_MAX);
      return make_code(n, t, env.rng.range(0, t), env.rng.chance(50));
    endfunction

    // Both modes mixed back to back with gaps, cuts and code changes
    task random_mix(int count);
      int detect_words;
      detect_words = 0;
      for (int i = 0; i < count; i++) begin
        acf_word w;
        acf_code c;
        c = env.sb.next_code();
        w = env.channel.new_word(c);
        env.channel.random_errors(w, env.rng.range(0, c.t + 2));
        if (ERASURE_EN && env.rng.chance(20)) env.channel.erasures(w, env.rng.range(1, 4), 1);
        if (env.rng.chance(20)) env.channel.gaps(w, 20, 3);
        if (env.rng.chance(5) && w.beats() > 1 && i < count - 1)
          w.cut_beats = env.rng.range(1, w.beats() - 1);
        w.pattern = "mix";
        w.count();
        if (c.detect) detect_words++;
        if (env.rng.chance(40)) send_then_switch(w, mixed_code());
        else send_rx(w);
        if (env.rng.chance(10)) env.rx.idle(env.rng.range(1, 20));
      end
      env.drain();
      $display("mixed traffic: %0d words, %0d in detect-only mode", count, detect_words);
    endtask

    // Beat by beat: max(a + D_BYPASS, previous out + 1) for detect-only,
    // V + LATENCY for correct mode
    function void check_switch(int first, acf_code plan[$], acf_word ws[$]);
      longint prev_out;
      int long_delay, last_delay, status_hi;
      prev_out   = -1;
      long_delay = -1;
      last_delay = -1;
      status_hi  = -1;
      for (int i = 0; i < plan.size(); i++) begin
        acf_exp_word x;
        int d_lo, d_hi, s;
        if (first + i >= rx_sent.size()) begin
          check(0, $sformatf("switch word %0d never opened", i));
          continue;
        end
        x = rx_sent[first+i];
        check(same_code(x.code, plan[i]), $sformatf(
              "switch word %0d decoded under %s", i, code_str(x.code)));
        check(x.status_seen && x.out_cycle.size() == x.k() && !x.failed, $sformatf(
              "switch word %0d incomplete or mismatched", i));
        if (x.out_cycle.size() != x.k() || x.k() == 0) continue;
        delays(x, d_lo, d_hi, s);
        if (!plan[i].detect) begin
          check(x.out_cycle[0] == x.virtual_start + LATENCY, $sformatf(
                "correct-mode switch word %0d left %0d cycles after V",
                i,
                x.out_cycle[0] - x.virtual_start
                ));
          check(x.out_cycle[0] > prev_out, $sformatf("switch word %0d overtook its predecessor", i
                ));
          check(s == STS_CORRECT_DELAY, $sformatf("switch word %0d status after %0d", i, s));
          check(!x.obs_uncorr, $sformatf("switch word %0d not corrected", i));
        end else begin
          for (int b = 0; b < x.k(); b++) begin
            longint due;
            due = x.in_cycle[b] + D_BYPASS;
            if (prev_out + 1 > due) due = prev_out + 1;
            check(
                x.out_cycle[b] == due, $sformatf(
                "detect switch word %0d beat %0d left in %0d, due in %0d", i, b, x.out_cycle[b], due
                ));
            if (i > 0 && !plan[i-1].detect && b == 0) begin
              long_delay = int'(x.out_cycle[0] - x.in_cycle[0]);
              check(long_delay > D_BYPASS, "detect word after correct mode not delayed");
            end
            last_delay = int'(x.out_cycle[b] - x.in_cycle[b]);
            prev_out   = x.out_cycle[b];
          end
          check_detect_status(ws[i], x);
          check_detect_status_time(first + i, $sformatf("detect switch word %0d", i));
          if (s > status_hi) status_hi = s;
        end
        prev_out = x.out_cycle[x.k()-1];
        if (i == 15) begin
          check(last_delay == D_BYPASS, $sformatf(
                "detect delay still %0d after the idle cycles", last_delay));
        end
      end
      $display(
          "detect-only after correct mode: delay %0d cycles under continuous traffic, %0d after single idle cycles, status at most %0d cycles after the last beat",
          long_delay, last_delay, status_hi);
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Detect-only word with a gap, and a cut word after a long gap
  //--------------------------------------------------------------------
  class test_detect_gap_word extends test_uc5_detect;
    function new(acf_env env);
      super.new(env, "detect_gap_word", 2);
    endfunction

    task gap_word(acf_code c, int e);
      acf_word w;
      acf_exp_word x;
      int d_lo, d_hi, s;
      w = env.channel.new_word(c);
      env.channel.random_errors(w, e);
      w.gap_before[5] = 5;
      w.pattern = "gap";
      w.count();
      send_rx(w);
      x = rx_sent[$];
      env.drain();
      check(x.k() == 17, "gap word is not 17 beats");
      for (int b = 0; b < x.k(); b++)
        check(x.in_cycle[b] - x.in_cycle[0] == b + (b >= 5 ? 5 : 0), $sformatf(
              "gap word beat %0d driven in the wrong cycle", b));
      delays(x, d_lo, d_hi, s);
      check(d_lo == D_BYPASS && d_hi == D_BYPASS, $sformatf(
            "gap word beat delay %0d..%0d", d_lo, d_hi));
      check_detect_status_time(rx_sent.size() - 1, "gap word");
      drained_status(rx_sent.size() - 1, "gap word");
      check_detect_status(w, x);
      $display(
          "detect-only gap word (%s, %0d errors): beat delay %0d..%0d, status %0d cycles after the last output beat, %0d after the last input beat",
          code_str(c), e, d_lo, d_hi, s, input_status_delay(rx_sent.size() - 1));
    endtask

    // The cut is only known at the next SOC
    task cut_word(acf_code c, int kept, int gap, acf_code next_code);
      acf_word w, next;
      acf_exp_word x;
      int i, d_lo, d_hi, s;
      longint cutting_soc;
      w = env.channel.new_word(c);
      env.channel.random_errors(w, 1);
      w.cut_beats = kept;
      w.pattern   = "cut";
      w.count();
      if (!same_code(next_code, env.sb.next_code())) send_then_switch(w, next_code);
      else send_rx(w);
      x = rx_sent[$];
      i = rx_sent.size() - 1;
      env.rx.idle(gap);
      next = env.channel.new_word(next_code);
      next.count();
      send_rx(next);
      env.drain();
      cutting_soc = rx_sent[$].in_cycle[0];
      check(x.cut && x.ended && x.end_cycle + 1 == cutting_soc, "cut word not framed as cut");
      delays(x, d_lo, d_hi, s);
      check(d_lo == D_BYPASS && d_hi == D_BYPASS, $sformatf(
            "cut word beat delay %0d..%0d", d_lo, d_hi));
      check(x.obs_uncorr && x.detect && !x.obs_poison && bit_exact(x) && !x.failed,
            "cut detect word status or data");
      if (i < sts_cycles.size()) begin
        check_detect_status_time(i, $sformatf("cut word of %0d beats", kept));
        drained_status(i, $sformatf("cut word of %0d beats", kept));
        $display(
            "detect-only cut word, %0d beats, %0d idle cycles, next word %s: status %0d cycles after the cutting SOC, %0d after the last output beat",
            kept, gap, next_code.detect ? "detect-only" : "correct mode", input_status_delay(i), s);
      end else begin
        check(0, "cut word has no status");
      end
    endtask

    virtual task run();
      acf_code c;
      watch();
      env.wait_cycles(2);
      if (!DETECT_EN) begin
        acf_log::error("this build has no detect-only mode");
        return;
      end
      c = make_code(544, 15, 15, 1);
      env.set_code(c);
      send_rx(env.channel.new_word(c));
      env.drain();
      gap_word(c, 0);
      gap_word(c, 3);
      env.set_code(make_code(528, 7, 7, 1));
      send_rx(env.channel.new_word(env.sb.next_code()));
      env.drain();
      gap_word(make_code(528, 7, 7, 1), 2);
      env.set_code(c);
      send_rx(env.channel.new_word(c));
      env.drain();
      cut_word(c, 5, 200, c);
      cut_word(c, 5, 0, c);
      cut_word(c, 16, 3, c);
      cut_word(c, 1, 200, c);
      cut_word(c, 9, 0, default_code());
      env.set_code(c);
      send_rx(env.channel.new_word(c));
      cut_word(c, 9, 30, default_code());
      report_drained_status();
      print_checks();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Use case 5: encoder
  //--------------------------------------------------------------------
  class test_modes_uc5_encoder extends acf_modes_test;
    function new(acf_env env);
      super.new(env, "modes_uc5_encoder", 40);
    endfunction

    function int random_switch_n(int t);
      int lo;
      lo = LANES * t + 1;
      if (lo < 4 * LANES + 1) lo = 4 * LANES + 1;
      return env.rng.range(lo, N_MAX);
    endfunction

    // Without the encoder the outputs stay low whatever comes in
    task absent();
      bit [31:0] data;
      env.set_tx_code(300, 9);
      env.apb.read(REG_TX_CODE, data);
      check(data == code_to_reg(make_code(300, 9, 0)), $sformatf("TX_CODE reads 0x%08h", data));
      env.apb.read(REG_TX_ACTIVE, data);
      check(data == 0, $sformatf("TX_ACTIVE reads 0x%08h", data));
      repeat (words) send_tx_random(N_MAX, T_MAX, 20);
      send_tx_random(N_MAX, T_MAX, 0, 5);
      send_tx_stray(3);
      env.txd.idle(ENC_LATENCY + 2 * B_MAX);
      send_rx(env.channel.new_word(default_code()));
      env.drain();
      check(tx_cycles.size() == 0, $sformatf(
            "%0d encoder beats without the encoder", tx_cycles.size()));
    endtask

    virtual task run();
      int unsigned msg[];
      int gaps[];
      int t_next, n_next;
      bit [31:0] data;
      watch();
      env.wait_cycles(2);
      if (!ENCODER_EN) begin
        absent();
        print_checks();
        return;
      end

      // Every last-beat width for every t, plus the shortest, 528 and N_MAX
      for (int t = 1; t <= T_MAX; t++) begin
        int lengths[$];
        lengths.push_back(LANES * t + 1);
        lengths.push_back(N_MAX);
        if (t == 7) lengths.push_back(528);
        for (int r = 0; r < LANES; r++) begin
          int lo_beats, hi_beats;
          lo_beats = (LANES * t + 1 - r + LANES - 1) / LANES;
          hi_beats = (N_MAX - r) / LANES;
          if (r == 0 && lo_beats < 1) lo_beats = 1;
          if (lo_beats <= hi_beats)
            lengths.push_back(LANES * env.rng.range(lo_beats, hi_beats) + r);
        end
        foreach (lengths[i]) begin
          env.set_tx_code(lengths[i], t);
          send_tx_random(lengths[i], t);
        end
      end
      env.txd.idle(ENC_LATENCY + B_MAX);

      // Code switches between back-to-back words, some with gaps
      t_next = 7;
      n_next = 528;
      env.set_tx_code(n_next, t_next);
      for (int i = 0; i < words; i++) begin
        int t, n;
        t = t_next;
        n = n_next;
        t_next = env.rng.range(1, T_MAX);
        n_next = random_switch_n(t_next);
        fork
          send_tx_random(n, t, (i % 4 == 3) ? 25 : 0);
          begin
            env.wait_cycles(1);
            env.set_tx_code(n_next, t_next);
          end
        join
      end
      env.txd.idle(ENC_LATENCY + B_MAX);

      // Random codes, gaps, cuts and stray beats
      for (int i = 0; i < words; i++) begin
        int t, n, beats;
        t = env.sb.tx_pending != null ? env.sb.tx_pending.t : env.sb.tx_active.t;
        n = env.sb.tx_pending != null ? env.sb.tx_pending.n : env.sb.tx_active.n;
        beats = beats_of(n);
        if (env.rng.chance(10) && beats > 1) beats = env.rng.range(1, beats - 1);
        if (beats >= 5 && env.rng.chance(50)) begin
          t_next = env.rng.range(1, T_MAX);
          n_next = env.rng.range(LANES * t_next + 1, N_MAX);
          fork
            send_tx_random(n, t, 20, beats);
            begin
              env.wait_cycles(1);
              env.set_tx_code(n_next, t_next);
            end
          join
        end else begin
          send_tx_random(n, t, 20, beats);
        end
        if (beats == beats_of(n) && env.rng.chance(10)) send_tx_stray(env.rng.range(1, 3));
        if (env.rng.chance(10)) env.txd.idle(env.rng.range(1, 30));
      end
      env.txd.idle(ENC_LATENCY + B_MAX);

      // Beats 0 to 4, five idle cycles, beats 5 to 16
      env.set_tx_code(N_MAX, T_MAX);
      repeat (2) begin
        random_message(N_MAX, T_MAX, msg);
        gaps = new[B_MAX];
        foreach (gaps[b]) gaps[b] = (b == 5) ? 5 : 0;
        send_tx(N_MAX, T_MAX, msg, gaps, B_MAX);
      end
      env.txd.idle(ENC_LATENCY + B_MAX);
      check_burst(tx_sent[tx_sent.size()-2]);
      check_burst(tx_sent[tx_sent.size()-1]);

      // A write that completes with the SOC beat applies from the next word
      for (int i = 0; i < 3; i++) begin
        longint written;
        env.set_tx_code(N_MAX, T_MAX);
        env.txd.idle(ENC_LATENCY);
        fork
          begin
            env.set_tx_code(300, 9);
            written = acf_log::cycle;
          end
          begin
            env.txd.idle(2);
            send_tx_random(N_MAX, T_MAX);
          end
        join
        check(
            tx_sent[$].in_cycle[0] == written, $sformatf(
            "TX_CODE write completed in cycle %0d, SOC beat in %0d", written, tx_sent[$].in_cycle[0]
            ));
        send_tx_random(300, 9);
      end
      env.txd.idle(ENC_LATENCY + B_MAX);

      // A second write replaces the pending code, an illegal one changes nothing
      env.set_tx_code(200, 3);
      env.set_tx_code(400, 11);
      send_tx_random(400, 11);
      env.set_tx_code(LANES * 5, 5);
      env.set_tx_code(N_MAX, 0);
      env.apb.read(REG_STATUS, data);
      check(data[0] == 1 && data[2] == 0, $sformatf(
            "STATUS reads 0x%08h after illegal TX_CODE writes", data));
      env.apb.write(REG_STATUS, 32'h1);
      send_tx_random(400, 11);
      env.read_config();

      // Cut words and stray beats
      env.set_tx_code(528, 7);
      send_tx_random(528, 7, 0, 1);
      send_tx_random(528, 7, 0, 16);
      send_tx_random(528, 7, 30, 9);
      env.txd.idle(7);
      send_tx_random(528, 7);
      send_tx_stray(2);
      send_tx_random(528, 7);
      env.txd.idle(3);
      send_tx_stray(1);
      env.set_tx_code(100, 3);
      send_tx_random(100, 3, 0, 2);
      send_tx_random(100, 3);
      send_tx_stray(4);
      env.txd.idle(40);
      send_tx_stray(2);
      send_tx_random(100, 3);

      env.txd.idle(ENC_LATENCY + B_MAX);
      env.drain();
      check_tx_beats();
      print_checks();
    endtask

    // One contiguous output burst whatever the input gaps
    function void check_burst(acf_exp_word w);
      int index;
      index = 0;
      foreach (tx_sent[i]) begin
        if (tx_sent[i] == w) break;
        index += tx_sent[i].k();
      end
      for (int b = 1; b < w.k(); b++) begin
        if (index + b >= tx_cycles.size()) begin
          check(0, "gapped encoder word incomplete");
          return;
        end
        check(tx_cycles[index+b] == tx_cycles[index+b-1] + 1, $sformatf(
              "gapped encoder word has an output gap before beat %0d", b));
      end
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Use case 5: encoder into the receive input
  //--------------------------------------------------------------------
  class test_uc5_loopback extends acf_modes_test;
    // Per word, in order: code, sent codeword, error and erasure patterns
    acf_code codes[$];
    acf_word loop_words[$];
    bit apb_busy;
    int rx_words_seen;

    function new(acf_env env);
      super.new(env, "uc5_loopback", 40);
    endfunction

    task apb_lock();
      while (apb_busy) @(negedge env.apb_vif.clk);
      apb_busy = 1;
    endtask

    task apb_unlock();
      apb_busy = 0;
    endtask

    // Pattern within capacity: 2e + f <= 2t
    function acf_word loop_word(acf_code c, int unsigned msg[], bit dirty);
      acf_word w;
      int unsigned cw[];
      w = new(c);
      w.id = -1;
      env.model.encode(c, msg, cw);
      foreach (cw[p]) begin
        w.sent[p] = cw[p];
        w.rx[p] = cw[p];
        w.erased[p] = 0;
      end
      w.pad_data = '0;
      w.pad_erase = '0;
      env.channel.touched = new[c.n];
      if (dirty) begin
        int f;
        f = ERASURE_EN ? env.rng.range(0, 2 * c.t) : 0;
        env.channel.erasures(w, f);
        env.channel.random_errors(w, env.rng.range(0, (2 * c.t - f) / 2));
        w.pattern = "loopback errors";
      end else begin
        w.pattern = "loopback clean";
      end
      w.count();
      return w;
    endfunction

    // Encoder output, one cycle later, on the receive input with the word's pattern
    task loop();
      fork
        forever begin
          bit valid, soc;
          beat_t data;
          @(posedge env.tx_vif.clk);
          valid = env.tx_vif.out_valid === 1'b1;
          soc   = env.tx_vif.out_soc === 1'b1;
          data  = env.tx_vif.out_data;
          @(negedge env.tx_vif.clk);
          if (!valid) begin
            env.rx.junk();
            continue;
          end
          if (soc) begin
            rx_words_seen++;
            if (rx_words_seen <= loop_words.size())
              env.sb.sent_queue.push_back(loop_words[rx_words_seen-1]);
          end
          env.rx_in_vif.valid = 1;
          env.rx_in_vif.soc   = soc;
          env.rx_in_vif.erase = '0;
          if (rx_words_seen >= 1 && rx_words_seen <= loop_words.size()) begin
            acf_word w;
            int b;
            w = loop_words[rx_words_seen-1];
            b = (env.sb.rx_cur == null || soc) ? 0 : env.sb.rx_cur.k();
            for (int lane = 0; lane < LANES; lane++) begin
              int p;
              p = b * LANES + lane;
              if (p < w.code.n) begin
                data[lane*SYM_W+:SYM_W]   = data[lane*SYM_W+:SYM_W] ^ (w.rx[p] ^ w.sent[p]);
                env.rx_in_vif.erase[lane] = w.erased[p];
              end
            end
          end
          env.rx_in_vif.data = data;
          if (soc)
            fork
              begin
                @(posedge env.rx_in_vif.clk);
                #(RELEASE_DELAY);
                rx_sent.push_back(env.sb.rx_cur);
                if (rx_words_seen < codes.size()) switch_rx(codes[rx_words_seen]);
              end
            join_none
        end
      join_none
    endtask

    task switch_rx(acf_code c);
      if (same_code(c, env.sb.next_code())) return;
      apb_lock();
      env.set_code(c);
      apb_unlock();
    endtask

    task switch_tx(acf_code c);
      if (env.sb.tx_pending == null && env.sb.tx_active.n == c.n && env.sb.tx_active.t == c.t)
        return;
      apb_lock();
      env.set_tx_code(c.n, c.t);
      apb_unlock();
    endtask

    virtual task run();
      int unsigned msgs[$][];
      if (!ENCODER_EN) begin
        acf_log::error("this build has no encoder");
        return;
      end
      watch();
      env.wait_cycles(2);

      // Codes with at least 9 beats leave room for both code writes
      for (int i = 0; i < words; i++) begin
        int t, n;
        int unsigned msg[];
        t = env.rng.range(1, T_MAX);
        n = env.rng.range(LANES * t + 1 > 8 * LANES + 1 ? LANES * t + 1 : 8 * LANES + 1, N_MAX);
        if (i % 10 == 0) begin
          t = 7;
          n = 528;
        end
        if (i % 10 == 5) begin
          t = T_MAX;
          n = N_MAX;
        end
        codes.push_back(make_code(n, t, t));
        random_message(n, t, msg);
        msgs.push_back(msg);
        loop_words.push_back(loop_word(codes[i], msg, i % 2 == 1));
      end

      switch_tx(codes[0]);
      switch_rx(codes[0]);
      loop();
      for (int i = 0; i < words; i++) begin
        int gaps[];
        gaps = new[beats_of(codes[i].n)];
        foreach (gaps[b]) gaps[b] = 0;
        if (i % 7 == 6) gaps[env.rng.range(1, gaps.size()-1)] = env.rng.range(1, 5);
        fork
          send_tx(codes[i].n, codes[i].t, msgs[i], gaps, gaps.size());
          if (i + 1 < words) begin
            env.wait_cycles(1);
            switch_tx(codes[i+1]);
          end
        join
      end
      env.txd.idle(ENC_LATENCY + 4);
      env.drain();

      check(rx_sent.size() == words, $sformatf("%0d words looped back of %0d", rx_sent.size(), words
            ));
      foreach (rx_sent[i]) begin
        acf_exp_word x;
        acf_word w;
        if (i >= words) break;
        x = rx_sent[i];
        w = loop_words[i];
        check(x != null && same_code(x.code, codes[i]), $sformatf(
              "loopback word %0d decoded under another code", i));
        if (x == null) continue;
        check(!x.failed && x.status_seen && x.obs_data.size() == x.k(), $sformatf(
              "loopback word %0d mismatched or incomplete", i));
        if (x.obs_data.size() != x.k()) continue;
        check(!x.obs_uncorr && !x.obs_poison, $sformatf(
              "loopback word %0d (%s) not corrected", i, w.pattern));
        check(
            x.symbols == changed_symbols(w), $sformatf(
            "loopback word %0d: %0d symbols changed, %0d injected", i, x.symbols, changed_symbols(w)
            ));
        for (int b = 0; b < x.k(); b++) begin
          beat_t d;
          d = '0;
          for (int lane = 0; lane < LANES; lane++)
          if (b * LANES + lane < w.code.n) d[lane*SYM_W+:SYM_W] = w.sent[b*LANES+lane][SYM_W-1:0];
          check(x.obs_data[b] == d, $sformatf("loopback word %0d beat %0d differs", i, b));
        end
      end
      check_tx_beats();
      env.read_counters();
      print_checks();
    endtask
  endclass

  function automatic acf_test create_modes_test(string name, acf_env env);
    test_modes_uc4_erasures uc4;
    test_uc5_detect detect;
    test_detect_gap_word gap_word;
    test_modes_uc5_encoder encoder;
    test_uc5_loopback loopback;
    case (name)
      "modes_uc4_erasures": begin
        uc4 = new(env);
        return uc4;
      end
      "uc5_detect": begin
        detect = new(env);
        return detect;
      end
      "detect_gap_word": begin
        gap_word = new(env);
        return gap_word;
      end
      "modes_uc5_encoder": begin
        encoder = new(env);
        return encoder;
      end
      "uc5_loopback": begin
        loopback = new(env);
        return loopback;
      end
      default: return null;
    endcase
  endfunction

endpackage
