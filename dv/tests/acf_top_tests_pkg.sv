// Top-level tests, one class each, picked by name with +TEST

package acf_top_tests_pkg;

  import acf_model_pkg::*;
  import acf_tb_pkg::*;

  class acf_test;
    acf_env env;
    string name;
    int words;

    function new(acf_env env, string name, int default_words);
      this.env = env;
      this.name = name;
      words = (env.words > 0) ? env.words : default_words;
    endfunction

    virtual function longint cycle_budget();
      return 200000 + longint'(words) * (B_MAX + 8) * 4;
    endfunction

    task reset_dut(int cycles);
      @(negedge env.rx_in_vif.clk);
      env.rx_in_vif.rst_n = 0;
      env.apb.release_bus();
      repeat (cycles) @(negedge env.rx_in_vif.clk);
      env.rx_in_vif.rst_n = 1;
    endtask

    virtual task run();
    endtask

    function acf_code default_code();
      return make_code(N_MAX, T_MAX, T_MAX, 0);
    endfunction

    // A word with e errors and f erasures placed at random
    function acf_word random_word(acf_code c, int e, int f, bit erase_on_correct = 0);
      acf_word w;
      w = env.channel.new_word(c);
      env.channel.erasures(w, f, erase_on_correct);
      env.channel.random_errors(w, e);
      w.pattern = $sformatf("e=%0d f=%0d", e, f);
      w.count();
      return w;
    endfunction

    function void expect_true(bit condition, string msg);
      if (!condition) acf_log::error({name, ": ", msg});
    endfunction

    function void check_all_corrected(acf_exp_word words[$]);
      foreach (words[i]) begin
        if (words[i].obs_uncorr || words[i].obs_poison)
          acf_log::error($sformatf(
                         "word %0d (%s) not corrected",
                         words[i].seq,
                         words[i].source == null ? "?" : words[i].source.pattern
                         ));
      end
    endfunction

    // Words, plus any check not tied to one word (registers, latency, rates)
    task report();
      int passed, failed;
      passed = env.sb.passed + env.sb.tx_passed;
      if (passed + env.sb.failed + env.sb.tx_failed == 0) acf_log::error("no word was checked");
      failed = env.sb.failed + env.sb.tx_failed + acf_log::errors - acf_log::word_errors;
      $display("%0d passed, %0d failed", passed, failed);
      if (acf_log::errors > 0 || failed > 0) $error("%s: %0d errors", name, acf_log::errors);
    endtask
  endclass

  //--------------------------------------------------------------------
  // RS(544,514) with 2e + f <= 30, back to back
  //--------------------------------------------------------------------
  class test_uc1_random extends acf_test;
    function new(acf_env env);
      super.new(env, "uc1_random", 20000);
    endfunction

    function acf_word draw(acf_code c);
      acf_word w;
      acf_channel ch;
      int kind, e, f;
      int weights[];
      ch = env.channel;
      w = ch.new_word(c);
      weights = '{25, 15, 15, 10, 10, 25};
      kind = env.rng.weighted(weights);
      case (kind)
        0: begin
          ch.random_errors(w, c.limit);
          w.pattern = "exactly_t";
        end
        1: ch.one_beat(w, env.rng.range(1, c.limit));
        2: ch.edges(w, env.rng.range(1, c.limit));
        3: ch.burst(w, env.rng.range(1, c.limit));
        4: begin
          if (ERASURE_EN) begin
            f = ch.dead_lane(w, 1);
            ch.random_errors(w, env.rng.range(0, (2 * c.limit - f) / 2));
          end else begin
            ch.random_errors(w, env.rng.range(0, c.limit));
            ch.erasures(w, env.rng.range(0, 2 * c.limit), 1);
            w.pattern = "ignored_erasures";
          end
        end
        default: begin
          f = ERASURE_EN ? env.rng.range(0, 2 * c.limit) : 0;
          e = env.rng.range(0, (2 * c.limit - f) / 2);
          ch.erasures(w, f);
          ch.random_errors(w, e);
          w.pattern = "random";
        end
      endcase
      w.count();
      return w;
    endfunction

    virtual task run();
      acf_code c;
      int patterns[string];
      c = default_code();
      env.wait_cycles(2);
      for (int i = 0; i < words; i++) begin
        acf_word w;
        w = draw(c);
        if (!w.within_radius())
          acf_log::error($sformatf("stimulus %s outside the radius", w.pattern));
        if (patterns.exists(w.pattern)) patterns[w.pattern]++;
        else patterns[w.pattern] = 1;
        env.rx.send(w);
      end
      env.drain();
      env.read_counters();
      foreach (patterns[name]) $display("  %-18s %0d words", name, patterns[name]);
      check_latency();
    endtask

    function void check_latency();
      int lo, hi;
      lo = 1 << 30;
      hi = 0;
      foreach (env.sb.latencies[i]) begin
        if (env.sb.latencies[i] < lo) lo = env.sb.latencies[i];
        if (env.sb.latencies[i] > hi) hi = env.sb.latencies[i];
      end
      $display("latency first symbol in to first symbol out: min %0d max %0d over %0d words", lo,
               hi, env.sb.latencies.size());
      expect_true(env.sb.latencies.size() == words, "not every word left");
      expect_true(lo == hi, "latency not constant");
      expect_true(hi <= 96, "latency above 96 cycles");
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Latency against error and erasure count
  //--------------------------------------------------------------------
  class test_latency extends acf_test;
    function new(acf_env env);
      super.new(env, "latency", 4);
    endfunction

    virtual task run();
      acf_code c;
      int es[$], fs[$];
      c = default_code();
      env.sb.keep_finished = 1;
      for (int e = 0; e <= T_MAX; e++) begin
        es.push_back(e);
        fs.push_back(0);
      end
      if (ERASURE_EN) begin
        for (int f = 2; f <= 2 * T_MAX; f += 2) begin
          es.push_back((2 * T_MAX - f) / 2);
          fs.push_back(f);
        end
        es.push_back(0);
        fs.push_back(2 * T_MAX + 1);
      end

      env.wait_cycles(2);
      foreach (es[i]) repeat (words) env.rx.send(random_word(c, es[i], fs[i]));
      env.drain();

      $display("  errors  erasures  words  latency");
      foreach (es[i]) begin
        int lo, hi, count;
        lo = 1 << 30;
        hi = -1;
        count = 0;
        foreach (env.sb.finished[j]) begin
          acf_exp_word w;
          w = env.sb.finished[j];
          if (w.source != null && w.source.errors == es[i] && w.source.erasures == fs[i] && w.out_cycle.size() > 0) begin
            int latency;
            latency = int'(w.out_cycle[0] - w.in_cycle[0]);
            if (latency < lo) lo = latency;
            if (latency > hi) hi = latency;
            count++;
          end
        end
        $display("  %6d  %8d  %5d  %0d..%0d", es[i], fs[i], count, lo, hi);
        expect_true(count == words, $sformatf(
                    "e=%0d f=%0d: %0d of %0d words left", es[i], fs[i], count, words));
        expect_true(lo == hi && lo == LATENCY, $sformatf(
                    "e=%0d f=%0d: latency %0d..%0d", es[i], fs[i], lo, hi));
        expect_true(hi <= 96, "latency above 96 cycles");
      end
    endtask
  endclass

  //--------------------------------------------------------------------
  // Beyond the limit, up to t+8 errors
  //--------------------------------------------------------------------
  class test_uc2_beyond extends acf_test;
    acf_code codes[$];

    function new(acf_env env, string name = "uc2_beyond", int default_words = 12);
      super.new(env, name, default_words);
      codes.push_back(make_code(544, 15, 15));
      codes.push_back(make_code(528, 7, 7));
      codes.push_back(make_code(544, 15, 11));
      codes.push_back(make_code(300, 9, 9));
      codes.push_back(make_code(100, 3, 3));
      codes.push_back(make_code(544, 2, 2));
      codes.push_back(make_code(40, 1, 1));
    endfunction

    virtual task run();
      env.sb.keep_finished = 1;
      foreach (codes[i]) sweep(codes[i]);
      env.drain();
      env.read_counters();
      summarize();
    endtask

    // From just past the limit to t+8. With erasures on, some words trade
    // errors for erasures at the same excess over the radius.
    task sweep(acf_code c);
      env.set_code(c);
      for (int e_total = c.limit + 1; e_total <= c.t + 8; e_total++) begin
        repeat (words) begin
          acf_word w;
          int e, f;
          e = e_total;
          f = 0;
          w = env.channel.new_word(c);
          if (ERASURE_EN && env.rng.chance(30)) begin
            f = env.rng.range(1, 2 * c.limit);
            e = e_total - (f + 1) / 2;
            env.channel.erasures(w, f);
            env.channel.random_errors(w, e);
          end else begin
            case (env.rng.range(
                0, 2
            ))
              0: env.channel.random_errors(w, e);
              1: env.channel.burst(w, e);
              default: env.channel.edges(w, e);
            endcase
          end
          w.count();
          env.rx.send(w);
        end
      end
    endtask

    function void summarize();
      int corrected, flagged;
      corrected = 0;
      flagged   = 0;
      foreach (env.sb.finished[i]) begin
        if (env.sb.finished[i].obs_uncorr) flagged++;
        else corrected++;
      end
      $display(
          "beyond t: %0d words flagged uncorrectable, %0d decoded to another codeword within the limit",
          flagged, corrected);
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Uncorrectable rate under independent symbol errors
  //--------------------------------------------------------------------
  class test_uc2_rate extends acf_test;
    function new(acf_env env);
      super.new(env, "uc2_rate", 2000);
    endfunction

    // P(X > t) for X ~ Bin(n, p), summed from the pmf recurrence
    function real binomial_tail(int n, int t, real p);
      real pmf, cdf;
      pmf = (1.0 - p) ** n;
      cdf = pmf;
      for (int k = 0; k < t; k++) begin
        pmf = pmf * (n - k) / (k + 1) * p / (1.0 - p);
        cdf += pmf;
      end
      return 1.0 - cdf;
    endfunction

    // The SciPy script checks the same figures from the CSV
    function void check_rate(real mean, acf_code c, int count, int uncorr);
      real tail, expected, sigma;
      tail = binomial_tail(c.n, c.t, mean / c.n);
      expected = count * tail;
      sigma = $sqrt(count * tail * (1.0 - tail));
      $display("  expected %0.1f, sigma %0.1f, deviation %0.2f sigma", expected, sigma,
               (uncorr - expected) / sigma);
      expect_true(uncorr >= expected - 3.0 * sigma && uncorr <= expected + 3.0 * sigma, $sformatf(
                  "mean %0.1f: uncorrectable count outside three sigma", mean));
    endfunction

    virtual function longint cycle_budget();
      return super.cycle_budget() * 3;
    endfunction

    virtual task run();
      real means[3];
      string path;
      int fd;
      acf_code c;
      means = '{12.0, 14.0, 16.0};
      c = default_code();
      // The SciPy check reads this file after the run
      if (!$value$plusargs("RESULT_FILE=%s", path) && !$value$plusargs("RATE_FILE=%s", path))
        path = "";
      fd = 0;
      if (path != "") begin
        fd = $fopen(path, "w");
        if (fd == 0) acf_log::error({"cannot write ", path});
        else $fdisplay(fd, "mean,n,t,words,uncorrectable");
      end
      env.sb.keep_finished = 1;
      foreach (means[m]) begin
        int uncorr;
        env.sb.finished.delete();
        for (int i = 0; i < words; i++) begin
          acf_word w;
          w = env.channel.new_word(c);
          env.channel.binomial(w, means[m]);
          w.count();
          env.rx.send(w);
        end
        env.drain();
        uncorr = 0;
        foreach (env.sb.finished[i]) if (env.sb.finished[i].obs_uncorr) uncorr++;
        $display("mean %0.1f errors per word: %0d of %0d words uncorrectable", means[m], uncorr,
                 env.sb.finished.size());
        check_rate(means[m], c, env.sb.finished.size(), uncorr);
        if (fd != 0)
          $fdisplay(
              fd, "%0.1f,%0d,%0d,%0d,%0d", means[m], c.n, c.t, env.sb.finished.size(), uncorr
          );
      end
      if (fd != 0) $fclose(fd);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Erasure sweep at t = 15
  //--------------------------------------------------------------------
  class test_review_erasures extends acf_test;
    function new(acf_env env);
      super.new(env, "review_erasures", 3);
    endfunction

    virtual task run();
      acf_code c;
      int es[$], fs[$];
      if (!ERASURE_EN) begin
        acf_log::error("this build has no erasure decoding");
        return;
      end
      c = default_code();
      for (int f = 0; f <= 2 * T_MAX; f++) begin
        es.push_back((2 * T_MAX - f) / 2);
        fs.push_back(f);
      end
      es.push_back(14);
      fs.push_back(2);
      es.push_back(7);
      fs.push_back(16);
      env.sb.keep_finished = 1;
      env.wait_cycles(2);
      foreach (es[i]) repeat (words) env.rx.send(random_word(c, es[i], fs[i]));
      env.drain();
      check_all_corrected(env.sb.finished);
    endtask
  endclass

  //--------------------------------------------------------------------
  // First, last, parity and random positions, t = 1..15
  //--------------------------------------------------------------------
  class test_review_positions extends acf_test;
    function new(acf_env env);
      super.new(env, "review_positions", 2);
    endfunction

    task position_words(acf_code c);
      acf_channel ch;
      ch = env.channel;
      env.set_code(c);
      repeat (words) begin
        acf_word w;
        w = ch.new_word(c);
        ch.hit(w, 0);
        w.pattern = "first";
        w.count();
        env.rx.send(w);
        w = ch.new_word(c);
        ch.hit(w, c.n - 1);
        w.pattern = "last";
        w.count();
        env.rx.send(w);
        w = ch.new_word(c);
        ch.hit(w, env.rng.range(c.n - 2 * c.t, c.n - 1));
        w.pattern = "parity";
        w.count();
        env.rx.send(w);
        w = ch.new_word(c);
        ch.edges(w, c.t);
        w.count();
        env.rx.send(w);
        w = ch.new_word(c);
        ch.random_errors(w, c.t);
        w.pattern = "random";
        w.count();
        env.rx.send(w);
      end
    endtask

    virtual task run();
      env.sb.keep_finished = 1;
      for (int t = 1; t <= T_MAX; t++) begin
        position_words(make_code(N_MAX, t, t));
        position_words(make_code(env.rng.range(LANES * t + 1, N_MAX - 1), t, t));
      end
      env.drain();
      check_all_corrected(env.sb.finished);
    endtask
  endclass

  //--------------------------------------------------------------------
  // t = 2 beyond the limit
  //--------------------------------------------------------------------
  class test_review_t2 extends test_uc2_beyond;
    function new(acf_env env);
      super.new(env, "review_t2", 40);
      codes.delete();
      codes.push_back(make_code(544, 2, 2));
    endfunction

    virtual task run();
      acf_code c;
      acf_word w;
      int positions[4];
      int unsigned values[4];
      c = codes[0];
      env.sb.keep_finished = 1;
      env.set_code(c);

      // Directed four-error word on the all-zero codeword
      positions = '{3, 100, 200, 543};
      values = '{850, 876, 791, 812};
      w = env.channel.new_word(c, 1);
      foreach (positions[i]) w.rx[positions[i]] = values[i];
      w.pattern = "directed";
      w.count();
      env.rx.send(w);
      env.drain();
      expect_true(
          env.sb.finished.size() == 1 && env.sb.finished[0].obs_uncorr && env.sb.finished[0].obs_poison,
          "directed four-error word not flagged uncorrectable");
      if (env.sb.finished.size() == 1)
        foreach (env.sb.finished[0].obs_data[b])
          expect_true(env.sb.finished[0].obs_data[b] == env.sb.finished[0].in_data[b],
                      "directed word not bit-exact");

      env.sb.finished.delete();
      sweep(c);
      env.drain();
      summarize();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Code changes between back-to-back words
  //--------------------------------------------------------------------
  class test_uc3_switch extends acf_test;
    function new(acf_env env);
      super.new(env, "uc3_switch", 400);
    endfunction

    function acf_code random_code();
      int t, n;
      t = env.rng.range(1, T_MAX);
      case (env.rng.range(
          0, 3
      ))
        0: n = N_MAX;
        1: n = LANES * t + 1;
        default: n = env.rng.range(LANES * t + 1, N_MAX);
      endcase
      if (env.rng.chance(10)) begin
        t = 7;
        n = 528;
      end
      return make_code(n, t, env.rng.range(0, t), DETECT_EN && env.rng.chance(15));
    endfunction

    function bit [31:0] illegal_value();
      acf_code c;
      case (env.rng.range(
          0, 4
      ))
        0: c = make_code(LANES * 3, 3, 3);
        1: c = make_code(N_MAX + 1, 15, 15);
        2: c = make_code(544, 0, 0);
        3: c = make_code(544, 8, 9);
        default: c = make_code(544, 15, 15, 1);
      endcase
      if (!DETECT_EN || code_legal(c)) c = make_code(544, 4, 5);
      return code_to_reg(c);
    endfunction

    // The word is built for the code the scoreboard predicts at its SOC
    function acf_word word_for(acf_code c);
      acf_word w;
      w = env.channel.new_word(c);
      env.channel.random_errors(w, env.rng.range(0, c.limit));
      w.count();
      return w;
    endfunction

    function acf_code code_at_next_soc();
      return env.sb.next_code();
    endfunction

    virtual task run();
      acf_code next;
      env.sb.keep_finished = 1;
      env.wait_cycles(2);
      for (int i = 0; i < words; i++) begin
        acf_word w;
        int action;
        w = word_for(code_at_next_soc());
        if (env.rng.chance(15)) env.channel.gaps(w, 20, 3);
        if (env.rng.chance(5) && w.beats() > 1 && i < words - 1)
          w.cut_beats = env.rng.range(1, w.beats() - 1);
        action = env.rng.range(0, 9);
        fork
          env.rx.send(w);
          begin
            if (action < 6) begin
              env.wait_cycles(env.rng.range(0, 2));
              env.set_code(random_code());
            end else if (action == 6) begin
              env.apb.write(REG_RX_CODE, illegal_value());
            end else if (action == 7) begin
              env.set_code(random_code());
              env.set_code(random_code());
            end
          end
        join
        if (action == 8) same_cycle_write();
      end
      env.drain();
      $display("code writes completing with an SOC beat: %0d", env.sb.same_cycle_writes);
      expect_true(env.sb.same_cycle_writes > 0 || words < 50, "no code write met an SOC beat");
      env.read_config();
      env.apb.write(REG_STATUS, 32'h1);
      env.read_config();
      env.read_counters();
    endtask

    // A write that completes in the cycle of an SOC beat is not taken by that word
    task same_cycle_write();
      acf_code old_code, written;
      acf_word w;
      old_code = code_at_next_soc();
      written = random_code();
      w = word_for(old_code);
      fork
        env.set_code(written);
        begin
          env.rx.idle(2);
          env.rx.send(w);
        end
      join
      expect_true(same_code(env.sb.rx_active, old_code), "same-cycle write model slipped");
    endtask
  endclass

  //--------------------------------------------------------------------
  // Heavy input gaps with code changes, cut words and stray beats
  //--------------------------------------------------------------------
  class test_gaps_random extends test_uc3_switch;
    function new(acf_env env);
      super.new(env);
      name = "gaps_random";
    endfunction

    virtual task run();
      env.sb.keep_finished = 0;
      env.wait_cycles(2);
      for (int i = 0; i < words; i++) begin
        acf_word w;
        acf_code c;
        c = code_at_next_soc();
        w = env.channel.new_word(c);
        if (ERASURE_EN && env.rng.chance(40)) begin
          int f;
          f = env.rng.range(0, 2 * c.limit);
          env.channel.erasures(w, f);
          env.channel.random_errors(w, env.rng.range(0, (2 * c.limit - f) / 2));
        end else begin
          env.channel.random_errors(w, env.rng.range(0, c.t + 2));
        end
        env.channel.gaps(w, 40, 6);
        if (env.rng.chance(8) && w.beats() > 1 && i < words - 1)
          w.cut_beats = env.rng.range(1, w.beats() - 1);
        w.count();
        fork
          env.rx.send(w);
          if (env.rng.chance(20)) env.set_code(random_code());
        join
        if (w.cut_beats == 0 && env.rng.chance(8)) env.rx.stray(env.rng.range(1, 3));
        if (env.rng.chance(10)) env.rx.idle(env.rng.range(1, 40));
      end
      env.drain();
      env.read_counters();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Shortest legal words at full load, back to back
  //--------------------------------------------------------------------
  class test_backlog extends test_uc3_switch;
    bit switching;

    function new(acf_env env);
      super.new(env);
      name = "backlog";
      if (env.words == 0) words = 60;
    endfunction

    function acf_code short_code(int t);
      return make_code(LANES * t + 1, t, t);
    endfunction

    // Every word carries the full radius, mostly in its last beat where
    // the roots come out together
    function acf_word loaded_word(acf_code c);
      acf_word w;
      int f, e, last;
      w = env.channel.new_word(c);
      f = ERASURE_EN ? 2 * env.rng.range(0, c.limit) : 0;
      e = c.limit - f / 2;
      env.channel.erasures(w, f);
      last = (w.beats() - 1) * LANES;
      if (env.rng.chance(50)) env.channel.random_errors(w, e, last > e ? last - e : 0, c.n - 1);
      else env.channel.random_errors(w, e);
      w.pattern = $sformatf("loaded e=%0d f=%0d", e, f);
      w.count();
      return w;
    endfunction

    task code_writer();
      while (switching) begin
        env.wait_cycles(env.rng.range(0, 6));
        if (switching) env.set_code(short_code(env.rng.range(1, T_MAX)));
      end
    endtask

    virtual task run();
      env.sb.keep_finished = 1;
      for (int t = 1; t <= T_MAX; t++) begin
        env.set_code(short_code(t));
        repeat (words) env.rx.send(loaded_word(short_code(t)));
      end
      env.drain();
      check_all_corrected(env.sb.finished);

      // Codes change under the stream
      env.sb.finished.delete();
      switching = 1;
      fork
        code_writer();
        begin
          repeat (words * T_MAX) env.rx.send(loaded_word(code_at_next_soc()));
          switching = 0;
        end
      join
      env.drain();
      env.read_counters();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Lane erasures
  //--------------------------------------------------------------------
  class test_uc4_erasures extends acf_test;
    function new(acf_env env);
      super.new(env, "uc4_erasures", 4);
    endfunction

    virtual task run();
      acf_code c;
      acf_exp_word expect_corrected[$];
      acf_exp_word expect_flagged[$];
      int first;
      if (!ERASURE_EN) begin
        acf_log::error("this build has no erasure decoding");
        return;
      end
      c = default_code();
      env.sb.keep_finished = 1;
      env.wait_cycles(2);

      for (int f = 0; f <= 2 * T_MAX; f++)
        repeat (words) env.rx.send(random_word(c, (2 * T_MAX - f) / 2, f));
      for (int i = 0; i < 8 * words; i++) begin
        int f;
        f = env.rng.range(1, 2 * T_MAX);
        env.rx.send(random_word(c, env.rng.range(0, (2 * T_MAX - f) / 2), f, 1));
      end
      repeat (2 * words) begin
        acf_word w;
        w = env.channel.new_word(c);
        void'(env.channel.dead_lane(w, 1));
        w.count();
        env.rx.send(w);
      end
      env.drain();
      foreach (env.sb.finished[i]) expect_corrected.push_back(env.sb.finished[i]);
      check_all_corrected(expect_corrected);

      first = env.sb.finished.size();
      for (int f = 2 * T_MAX + 1; f <= 2 * T_MAX + 4; f++)
        repeat (words) env.rx.send(random_word(c, 0, f));
      env.drain();
      env.read_counters();
      for (int i = first; i < env.sb.finished.size(); i++) begin
        expect_true(env.sb.finished[i].obs_uncorr && env.sb.finished[i].obs_poison, $sformatf(
                    "word with %0d erasures not flagged", env.sb.finished[i].source.erasures));
      end
    endtask
  endclass

  //--------------------------------------------------------------------
  // Encoder against the reference and in loopback
  //--------------------------------------------------------------------
  class test_uc5_encoder extends acf_test;
    function new(acf_env env);
      super.new(env, "uc5_encoder", 20);
    endfunction

    // Every legal code is encoded once and decoded once in loopback
    virtual function longint cycle_budget();
      return super.cycle_budget() + 2 * T_MAX * N_MAX * (B_MAX + 8);
    endfunction

    virtual task run();
      acf_exp_word encoded[$];
      if (!ENCODER_EN) begin
        // Outputs must stay low while the transmit port is driven
        env.txd.send(N_MAX, B_MAX);
        env.txd.idle(ENC_LATENCY + B_MAX + 8);
        env.rx.send(env.channel.new_word(default_code()));
        env.drain();
        return;
      end
      env.sb.keep_finished = 1;

      // Every legal code once, some words with gaps
      for (int t = 1; t <= T_MAX; t++) begin
        for (int n = LANES * t + 1; n <= N_MAX; n++) begin
          env.set_tx_code(n, t);
          env.txd.send(n, beats_of(n), env.rng.chance(10) ? 20 : 0);
        end
      end

      // Back to back under a few codes
      for (int t = 1; t <= T_MAX; t += 7) begin
        int n;
        n = env.rng.range(LANES * t + 1, N_MAX);
        env.set_tx_code(n, t);
        repeat (words) env.txd.send(n, beats_of(n));
      end

      // Cut word, then a full one
      env.set_tx_code(N_MAX, T_MAX);
      env.txd.send(N_MAX, 5);
      env.txd.send(N_MAX, B_MAX);
      env.txd.idle(ENC_LATENCY + B_MAX + 4);
      env.drain();

      // Loopback of every full encoded word
      foreach (env.sb.tx_finished[i])
        if (!env.sb.tx_finished[i].cut) encoded.push_back(env.sb.tx_finished[i]);
      env.sb.finished.delete();
      foreach (encoded[i]) begin
        acf_word w;
        acf_code c;
        c = make_code(encoded[i].code.n, encoded[i].code.t, encoded[i].code.t);
        if (!same_code(c, env.sb.next_code())) env.set_code(c);
        w = new(c);
        w.id = -1;
        for (int p = 0; p < c.n; p++) begin
          w.sent[p] = get_sym(encoded[i].out_data[p/LANES], p % LANES);
          w.rx[p] = w.sent[p];
          w.erased[p] = 0;
        end
        w.pattern = "loopback";
        env.rx.send(w);
      end
      env.drain();
      foreach (env.sb.finished[i]) begin
        if (env.sb.finished[i].detect) continue;
        expect_true(!env.sb.finished[i].obs_uncorr && env.sb.finished[i].symbols == 0, $sformatf(
                    "loopback word %0d not clean", env.sb.finished[i].seq));
      end
    endtask
  endclass

  //--------------------------------------------------------------------
  // Reset under traffic, counters and registers
  //--------------------------------------------------------------------
  class test_uc6_reset extends acf_test;
    function new(acf_env env);
      super.new(env, "uc6_reset", 40);
    endfunction

    task traffic(int count);
      acf_code c;
      c = env.sb.rx_active;
      for (int i = 0; i < count; i++) begin
        acf_word w;
        int kind;
        kind = env.rng.range(0, 9);
        w = env.channel.new_word(c);
        if (kind < 5) env.channel.random_errors(w, env.rng.range(0, c.limit));
        else if (kind < 7) env.channel.random_errors(w, c.t + env.rng.range(1, 6));
        else if (kind == 7 && i < count - 1) w.cut_beats = env.rng.range(1, w.beats() - 1);
        if (env.rng.chance(20)) env.channel.gaps(w, 10, 3);
        w.count();
        env.rx.send(w);
        if (w.cut_beats == 0 && env.rng.chance(10)) env.rx.stray(env.rng.range(1, 2));
      end
    endtask

    task registers();
      env.read_config();
      env.apb.write(REG_ID, 32'h1234_5678);
      env.apb.write(REG_FEATURES, 32'hFFFF_FFFF);
      env.read_check(REG_ID);
      env.read_check(12'h020);
      env.apb.write(12'h024, 32'h5555_AAAA);
      env.read_check(12'h070);
      env.read_check(12'h100);
      env.read_check(12'hFFC);
      env.read_check(REG_ID | 12'h3);
      env.read_check(REG_FEATURES | 12'h1);
      env.read_check(REG_WORDS | 12'h2);
      env.read_check(REG_HIST + 12'h4 | 12'h3);

      // Byte strobes merge on the stored code
      env.apb.write(REG_RX_CODE, 32'h0000_0200, 4'b0001);
      env.read_check(REG_RX_CODE);
      env.read_check(REG_STATUS);
      env.apb.write(REG_RX_CODE, code_to_reg(make_code(200, 5, 4)) | 32'h0000_F000, 4'b0110);
      env.read_check(REG_RX_CODE);
      env.read_check(REG_STATUS);
      env.apb.write(REG_STATUS, 32'h1);
      env.read_check(REG_STATUS);
      env.apb.write(REG_RX_CODE, code_to_reg(default_code()));
      if (ENCODER_EN) begin
        env.apb.write(REG_TX_CODE, code_to_reg(make_code(LANES * 4, 4, 0)));
        env.read_check(REG_STATUS);
        env.apb.write(REG_STATUS, 32'h1);
        env.apb.write(REG_TX_CODE, code_to_reg(make_code(LANES * 4 + 1, 4, 0)));
        env.read_check(REG_STATUS);
        env.read_check(REG_TX_CODE);
        env.apb.write(REG_TX_CODE, code_to_reg(make_code(N_MAX, T_MAX, 0)));
      end
      env.read_config();
    endtask

    virtual function longint cycle_budget();
      return super.cycle_budget() * 4;
    endfunction

    // An access whose setup phase falls in reset must not be answered
    task access_across_reset();
      virtual acf_apb_if bus;
      bus = env.apb_vif;
      @(negedge bus.clk);
      env.rx_in_vif.rst_n = 0;
      bus.psel = 1;
      bus.penable = 0;
      bus.pwrite = 0;
      bus.paddr = REG_ID;
      @(negedge bus.clk);
      bus.penable = 1;
      repeat (2) @(negedge bus.clk);
      env.rx_in_vif.rst_n = 1;
      repeat (4) begin
        @(posedge bus.clk);
        expect_true(bus.pready !== 1'b1, "pready for an access that started in reset");
      end
      @(negedge bus.clk);
      env.apb.release_bus();
    endtask

    virtual task run();
      acf_code c;

      // Registers out of reset
      env.wait_cycles(1);
      env.read_config();
      env.read_counters();
      registers();

      // Mixed traffic and counters
      env.set_code(make_code(N_MAX, T_MAX, T_MAX));
      traffic(words);
      env.drain();
      env.read_counters();
      env.apb.write(REG_CTRL, 32'h1);
      env.read_counters();

      // Reset in the middle of traffic, which goes on through and after it.
      // The APB read starts in the first cycle after reset.
      repeat (4) begin
        fork
          traffic(4);
          if (ENCODER_EN) repeat (4) env.txd.send(N_MAX, B_MAX, 10);
          begin
            bit [31:0] data;
            bit slverr;
            env.wait_cycles(env.rng.range(1, 3 * B_MAX));
            reset_dut(env.rng.range(1, 5));
            env.apb.access(0, REG_STATUS, '0, 4'h0, data, slverr, 1);
          end
        join
        env.drain();
        env.read_counters();
        env.read_config();
      end

      access_across_reset();
      env.read_config();

      // Reset with codes pending
      env.set_code(make_code(300, 9, 8));
      if (ENCODER_EN) env.set_tx_code(300, 9);
      reset_dut(2);
      env.read_config();
      env.read_counters();
      c = default_code();
      env.rx.send(env.channel.new_word(c));
      env.drain();
      env.read_counters();
    endtask
  endclass

  function automatic acf_test create_test(string name, acf_env env);
    test_uc1_random uc1;
    test_latency latency;
    test_uc2_beyond uc2_beyond;
    test_uc2_rate uc2_rate;
    test_review_erasures review_erasures;
    test_review_positions review_positions;
    test_review_t2 review_t2;
    test_uc3_switch uc3;
    test_uc4_erasures uc4;
    test_gaps_random gaps;
    test_backlog backlog;
    test_uc5_encoder uc5;
    test_uc6_reset uc6;
    case (name)
      "uc1_random": begin
        uc1 = new(env);
        return uc1;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "uc2_beyond": begin
        uc2_beyond = new(env);
        return uc2_beyond;
      end
      "uc2_rate": begin
        uc2_rate = new(env);
        return uc2_rate;
      end
      "review_erasures": begin
        review_erasures = new(env);
        return review_erasures;
      end
      "review_positions": begin
        review_positions = new(env);
        return review_positions;
      end
      "review_t2": begin
        review_t2 = new(env);
        return review_t2;
      end
      "uc3_switch": begin
        uc3 = new(env);
        return uc3;
      end
      "backlog": begin
        backlog = new(env);
        return backlog;
      end
      "gaps_random": begin
        gaps = new(env);
        return gaps;
      end
      "uc4_erasures": begin
        uc4 = new(env);
        return uc4;
      end
      "uc5_encoder": begin
        uc5 = new(env);
        return uc5;
      end
      "uc6_reset": begin
        uc6 = new(env);
        return uc6;
      end
      default: return null;
    endcase
  endfunction

endpackage
