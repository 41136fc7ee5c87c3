// Top-level tests for reset, registers, counters and the review's stress cases

package acf_top_tests_stress_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_top_tests_pkg::*;

  localparam int COUNTER_REGS = 6;

  class acf_stress_test extends acf_test;
    int items;
    int sent_words;
    int sent_cuts;
    int sent_strays;

    function new(acf_env env, string name, int default_words);
      super.new(env, name, default_words);
      items = 0;
    endfunction

    // Checks of our own count as items next to the scoreboard's words
    function void check(bit condition, string msg);
      if (condition) items++;
      else acf_log::error({name, ": ", msg});
    endfunction

    // The base report counts words only, so we add our items to the
    // scoreboard's pass count just before it runs.
    function void add_items();
      env.sb.passed += items;
      items = 0;
    endfunction

    function acf_code code_of(int n, int t, int limit = -1, bit detect = 0);
      return make_code(n, t, (limit < 0) ? t : limit, detect);
    endfunction

    function acf_word word_with(acf_code c, int e, int f = 0);
      acf_word w;
      w = env.channel.new_word(c);
      if (f > 0) env.channel.erasures(w, f);
      env.channel.random_errors(w, e);
      w.pattern = $sformatf("e=%0d f=%0d", e, f);
      w.count();
      return w;
    endfunction

    function acf_word correctable_word(acf_code c);
      int f;
      f = (ERASURE_EN && !c.detect && env.rng.chance(30)) ? env.rng.range(0, 2 * c.limit) : 0;
      return word_with(c, env.rng.range(0, (2 * c.limit - f) / 2), f);
    endfunction

    //------------------------------------------------------------------
    // Registers
    //------------------------------------------------------------------
    task read(bit [11:0] addr, output bit [31:0] data, input bit back_to_back = 0);
      bit slverr;
      env.apb.access(0, addr, '0, 4'h0, data, slverr, back_to_back);
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit back_to_back = 0);
      bit [31:0] rdata;
      bit slverr;
      env.apb.access(1, addr, data, strb, rdata, slverr, back_to_back);
    endtask

    task read_expect(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      read(addr, data);
      check(data == expected, $sformatf("%s read 0x%08h, expected 0x%08h", what, data, expected));
    endtask

    // Every counter, low then high, back to back
    task read_all_counters(output longint unsigned values[NUM_COUNTERS]);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        bit [11:0] addr;
        bit [31:0] low, high;
        addr = (i < COUNTER_REGS) ? REG_WORDS + 8 * i : REG_HIST + 8 * (i - COUNTER_REGS);
        read(addr, low, i > 0);
        read(addr + 4, high, 1);
        values[i] = {high[15:0], low};
        check(high[31:16] == 0, $sformatf("counter 0x%03h high word bits 31:16 set", addr));
      end
    endtask

    // Without the encoder TX_PENDING is one of its fields and reads zero,
    // while the scoreboard keeps the written code pending, so we drop it.
    task tx_write(bit [31:0] data, bit [3:0] strb = 4'hF);
      write(REG_TX_CODE, data, strb);
      if (!ENCODER_EN) env.sb.tx_pending = null;
    endtask

    task expect_counters_zero(string when);
      longint unsigned values[NUM_COUNTERS];
      read_all_counters(values);
      foreach (values[i])
        check(values[i] == 0, $sformatf("%s: counter %0d reads %0d", when, i, values[i]));
    endtask

    task expect_default_codes(string when);
      bit [31:0] rx_default, tx_default;
      rx_default = code_to_reg(default_code());
      tx_default = code_to_reg(make_code(N_MAX, T_MAX, 0));
      read_expect(REG_RX_CODE, rx_default, {when, ": RX_CODE"});
      read_expect(REG_RX_ACTIVE, rx_default, {when, ": RX_ACTIVE"});
      read_expect(REG_TX_CODE, tx_default, {when, ": TX_CODE"});
      read_expect(REG_TX_ACTIVE, ENCODER_EN ? tx_default : 32'h0, {when, ": TX_ACTIVE"});
      read_expect(REG_STATUS, 32'h0, {when, ": STATUS"});
    endtask

    //------------------------------------------------------------------
    // Stimulus helpers
    //------------------------------------------------------------------

    // Drives beat 0 on the current falling edge, for a word that must
    // start in a given cycle
    task send_now(acf_word w);
      virtual acf_rx_in_if vif;
      vif = env.rx_in_vif;
      env.sb.sent_queue.push_back(w);
      vif.valid = 1;
      vif.soc   = 1;
      vif.data  = w.beat_data(0);
      vif.erase = w.beat_erase(0);
      for (int b = 1; b < w.beats_to_send(); b++) begin
        env.rx.idle(w.gap_before[b]);
        env.rx.send_beat(0, w.beat_data(b), w.beat_erase(b));
      end
      env.rx.release_after_edge();
    endtask

    task tx_send_now(int beats);
      virtual acf_tx_if vif;
      vif = env.tx_vif;
      for (int b = 0; b < beats; b++) begin
        if (b > 0) @(negedge vif.clk);
        vif.in_valid = 1;
        vif.in_soc   = (b == 0);
        for (int i = 0; i < DATA_W; i += 32) vif.in_data[i+:32] = env.rng.next();
      end
      @(posedge vif.clk);
      #(RELEASE_DELAY);
      env.txd.junk();
    endtask

    // Nothing may leave while no word is in flight
    task expect_quiet(int cycles, string when);
      int beats;
      beats = 0;
      repeat (cycles) begin
        @(posedge env.rx_in_vif.clk);
        if (env.rx_out_vif.valid !== 1'b0 || env.rx_out_vif.sts_valid !== 1'b0 ||
            env.tx_vif.out_valid !== 1'b0)
          beats++;
      end
      check(beats == 0, $sformatf("%s: %0d cycles with output activity", when, beats));
    endtask

    // The write completes three cycles after the SOC of the word being
    // sent, so the next word takes the new code when this one has at least
    // 4 beats. Shorter words get a gap before the next SOC.
    task write_code_after_soc(int seq, acf_code c);
      bit [31:0] rdata;
      bit slverr;
      while (env.sb.rx_seq <= seq) @(negedge env.rx_in_vif.clk);
      env.apb.access(1, REG_RX_CODE, code_to_reg(c), 4'hF, rdata, slverr, 1);
    endtask

    task send_then_switch(acf_word w, acf_code next);
      int seq;
      seq = env.sb.rx_seq;
      if (next == null || same_code(next, env.sb.next_code())) env.rx.send(w);
      else
        fork
          env.rx.send(w);
          write_code_after_soc(seq, next);
        join
    endtask

    // Each word must have run under the code it was built for
    function void check_codes_taken();
      int wrong, checked;
      wrong   = 0;
      checked = 0;
      foreach (env.sb.finished[i]) begin
        acf_exp_word w;
        acf_word source;
        w = env.sb.finished[i];
        source = w.source;
        if (source == null) continue;
        checked++;
        if (!same_code(source.code, w.code)) begin
          wrong++;
          acf_log::error(
              $sformatf(
              "word %0d built for %s ran under %s", w.seq, code_str(source.code), code_str(w.code)
              ));
        end
      end
      check(checked > 0 && wrong == 0, $sformatf(
            "%0d of %0d words did not run under their own code", wrong, checked));
    endfunction

    function void check_constant_latency(string what);
      int lo, hi, count;
      lo = 1 << 30;
      hi = -1;
      count = 0;
      foreach (env.sb.finished[i]) begin
        acf_exp_word w;
        int gaps;
        w = env.sb.finished[i];
        if (w.detect || w.cut || w.out_cycle.size() == 0) continue;
        gaps = int'(w.in_cycle[w.k()-1] - w.in_cycle[0]) - (w.k() - 1);
        if (gaps != 0) continue;
        lo = (w.out_cycle[0] - w.in_cycle[0] < lo) ? int'(w.out_cycle[0] - w.in_cycle[0]) : lo;
        hi = (w.out_cycle[0] - w.in_cycle[0] > hi) ? int'(w.out_cycle[0] - w.in_cycle[0]) : hi;
        count++;
      end
      $display("%s: latency %0d..%0d over %0d words without gaps", what, lo, hi, count);
      check(count > 0 && lo == LATENCY && hi == LATENCY, $sformatf(
            "%s: latency %0d..%0d, expected %0d", what, lo, hi, LATENCY));
    endfunction

    function void check_all_clean(string what);
      int bad;
      bad = 0;
      foreach (env.sb.finished[i]) begin
        acf_exp_word w;
        w = env.sb.finished[i];
        if (w.detect) continue;
        if (w.obs_uncorr || w.obs_poison || w.failed) bad++;
      end
      check(env.sb.finished.size() > 0 && bad == 0, $sformatf(
            "%s: %0d of %0d words not corrected", what, bad, env.sb.finished.size()));
    endfunction

    task finish_run();
      env.drain();
      add_items();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Reset alone, under traffic and with an access in the first cycle
  //--------------------------------------------------------------------
  class test_uc6_reset_full extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "uc6_reset_full", 4);
    endfunction

    // Codes active and pending, CFG_ERR set and a framing error counted
    task dirty_state();
      write(REG_RX_CODE, code_to_reg(code_of(LANES * 4 + 1, 4)));
      env.rx.send(word_with(code_of(LANES * 4 + 1, 4), 1));
      write(REG_RX_CODE, code_to_reg(code_of(300, 9, 8)));
      write(REG_RX_CODE, code_to_reg(code_of(LANES * 4, 4)));
      tx_write(code_to_reg(make_code(200, 5, 0)));
      if (ENCODER_EN) env.txd.send(200, beats_of(200));
      tx_write(code_to_reg(make_code(300, 9, 0)));
      env.rx.stray(2);
    endtask

    function int tx_next_n();
      return (env.sb.tx_pending != null) ? env.sb.tx_pending.n : env.sb.tx_active.n;
    endfunction

    // Reset lands inside word `hit` of both streams, which run in step.
    // The hold is kept short enough that the word goes on after reset.
    task reset_in_word(int hit, bit with_tx);
      int seq, beat, hold, tx_n;
      acf_code c;
      c    = env.sb.next_code();
      tx_n = tx_next_n();
      seq  = env.sb.rx_seq;
      hold = env.rng.range(1, 2);
      beat = env.rng.range(1, beats_of(c.n) - 4);
      fork
        for (int i = 0; i <= hit; i++) env.rx.send(word_with(c, env.rng.range(0, c.limit)));
        if (with_tx && ENCODER_EN)
          for (int i = 0; i <= hit; i++) env.txd.send(tx_n, beats_of(tx_n));
        begin
          while (env.sb.rx_seq <= seq + hit) @(negedge env.rx_in_vif.clk);
          repeat (beat - 1) @(negedge env.rx_in_vif.clk);
          reset_dut(hold);
        end
      join
      $display("reset after beat %0d of word %0d (%s) for %0d cycles", beat, hit, code_str(c),
               hold);
    endtask

    virtual task run();
      bit [31:0] data;
      bit slverr;

      // Reset alone
      expect_default_codes("after the first reset");
      expect_counters_zero("after the first reset");
      env.rx.send(word_with(default_code(), 2));
      env.rx.stray(1);
      dirty_state();
      env.drain();
      write(REG_RX_CODE, 32'h0);
      reset_dut(3);
      expect_quiet(8, "idle reset");
      expect_default_codes("after an idle reset");
      expect_counters_zero("after an idle reset");

      // Mid-word on both sides with words in flight, rest of the word
      // arriving without SOC
      for (int round = 0; round < words; round++) begin
        dirty_state();
        if (DETECT_EN && round % 2) write(REG_RX_CODE, code_to_reg(code_of(300, 9, 8, 1)));
        reset_in_word(env.rng.range(1, 3), 1);
        expect_quiet(LATENCY + 2 * B_MAX + 8, "after reset under traffic");
        expect_default_codes("after reset under traffic");
        expect_counters_zero("after reset under traffic");
        env.sb.keep_finished = 1;
        env.sb.finished.delete();
        repeat (3) env.rx.send(correctable_word(default_code()));
        env.drain();
        check_all_clean("traffic after reset");
        env.sb.keep_finished = 0;
      end

      // Receive side alone
      reset_in_word(0, 0);
      expect_quiet(LATENCY + B_MAX, "after a receive-only reset");
      expect_counters_zero("after a receive-only reset");

      // Many one-beat words in flight
      repeat (50) begin
        acf_word w;
        w = correctable_word(default_code());
        w.cut_beats = 1;
        env.rx.send(w);
      end
      reset_dut(2);
      expect_quiet(LATENCY + 2 * B_MAX, "after reset behind one-beat words");
      expect_counters_zero("after reset behind one-beat words");

      // Access and SOC beats in the first cycle after reset
      for (int round = 0; round < words; round++) begin
        acf_word first;
        acf_code next;
        int tx_before;
        dirty_state();
        env.rx.send(word_with(env.sb.next_code(), 1));
        if (ENCODER_EN) env.txd.send(tx_next_n(), 3);
        reset_dut(env.rng.range(1, 4));
        first = word_with(default_code(), env.rng.range(0, T_MAX));
        next = code_of(env.rng.range(LANES * 9 + 1, N_MAX), 9);
        env.sb.keep_finished = 1;
        env.sb.finished.delete();
        tx_before = env.sb.tx_passed;
        fork
          send_now(first);
          if (ENCODER_EN) tx_send_now(B_MAX);
          if (round % 2 == 0) env.apb.access(0, REG_WORDS, '0, 4'h0, data, slverr, 1);
          else env.apb.access(1, REG_RX_CODE, code_to_reg(next), 4'hF, data, slverr, 1);
        join
        if (round % 2 == 0) next = default_code();
        repeat (2) env.rx.send(correctable_word(next));
        if (ENCODER_EN) env.txd.send(N_MAX, B_MAX);
        env.drain();
        check(env.sb.finished.size() == 3, $sformatf(
              "%0d words left after the first-cycle SOC", env.sb.finished.size()));
        check(env.sb.tx_passed - tx_before == (ENCODER_EN ? 2 : 0), $sformatf(
              "%0d encoded words passed after the first-cycle SOC", env.sb.tx_passed - tx_before));
        check_all_clean("first-cycle SOC");
        check_codes_taken();
        env.sb.keep_finished = 0;
        expect_counters_zero_except_traffic();
      end
      finish_run();
    endtask

    // After the first-cycle round: three words, nothing else counted
    task expect_counters_zero_except_traffic();
      longint unsigned values[NUM_COUNTERS];
      read_all_counters(values);
      check(values[0] == 3, $sformatf("WORDS %0d after three words", values[0]));
      check(values[2] == 0 && values[5] == 0, $sformatf(
            "UNCORR_WORDS %0d, FRAME_ERRS %0d after reset", values[2], values[5]));
    endtask
  endclass

  //--------------------------------------------------------------------
  // Counters and registers over APB
  //--------------------------------------------------------------------
  class test_uc6_counters extends acf_stress_test;
    int uncorr_floor;

    function new(acf_env env);
      super.new(env, "uc6_counters", 60);
    endfunction

    task send_counted(acf_word w, bit stray_after = 0);
      env.rx.send(w);
      sent_words++;
      if (w.cut_beats > 0) begin
        sent_cuts++;
        uncorr_floor++;
      end
      if (stray_after) begin
        int beats;
        beats = env.rng.range(1, 3);
        env.rx.stray(beats);
        sent_strays += beats;
      end
    endtask

    task mixed_traffic(int count);
      acf_code c, limited, detect;
      c = default_code();
      limited = code_of(N_MAX, T_MAX, 10);
      detect = code_of(N_MAX, T_MAX, T_MAX, 1);
      env.set_code(c);

      // Every histogram bin, then random kinds
      for (int e = 0; e <= T_MAX; e++) send_counted(word_with(c, e));
      for (int i = 0; i < count; i++) begin
        acf_word w;
        case (env.rng.range(
            0, 7
        ))
          0: w = word_with(c, 0);
          1, 2: w = correctable_word(c);
          3: w = word_with(c, T_MAX + env.rng.range(1, 6));
          4: begin
            w = correctable_word(c);
            w.cut_beats = env.rng.range(1, w.beats() - 1);
          end
          5: w = word_with(c, env.rng.range(0, T_MAX), ERASURE_EN ? 2 * T_MAX + 1 : 0);
          default: w = correctable_word(c);
        endcase
        if (ERASURE_EN && w.erasures > 2 * T_MAX && w.cut_beats == 0) uncorr_floor++;
        if (env.rng.chance(15)) env.channel.gaps(w, 10, 3);
        send_counted(w, w.cut_beats == 0 && env.rng.chance(10));
      end
      send_counted(word_with(c, 1));

      // Limit below t: the extra errors are flagged
      env.set_code(limited);
      for (int e = 9; e <= T_MAX; e++) begin
        send_counted(word_with(limited, e));
        if (e > limited.limit) uncorr_floor++;
      end

      // Detect-only words, clean and with errors
      if (DETECT_EN) begin
        env.set_code(detect);
        for (int i = 0; i < 8; i++) begin
          acf_word w;
          w = word_with(detect, (i % 2) ? env.rng.range(1, 20) : 0);
          if (i == 5) w.cut_beats = 3;
          else if (w.errors > 0) uncorr_floor++;
          send_counted(w);
        end
        send_counted(word_with(detect, 0));
      end
      env.set_code(c);
      send_counted(word_with(c, 2));
      env.drain();
    endtask

    // Counters against the scoreboard (checked on every read) and
    // against what we sent
    task check_counters(string when);
      longint unsigned v[NUM_COUNTERS];
      longint unsigned hist_sum, hist_weighted;
      read_all_counters(v);
      hist_sum = 0;
      hist_weighted = 0;
      for (int i = 0; i < HIST_BINS; i++) begin
        hist_sum += v[COUNTER_REGS+i];
        hist_weighted += i * v[COUNTER_REGS+i];
      end
      $display(
          "%s: WORDS %0d CORR_WORDS %0d UNCORR_WORDS %0d CORR_SYMS %0d CORR_BITS %0d FRAME_ERRS %0d",
          when, v[0], v[1], v[2], v[3], v[4], v[5]);
      check(v[0] == sent_words, $sformatf("%s: WORDS %0d, sent %0d", when, v[0], sent_words));
      check(v[5] == sent_cuts + sent_strays, $sformatf(
            "%s: FRAME_ERRS %0d, sent %0d cut words and %0d stray beats",
            when,
            v[5],
            sent_cuts,
            sent_strays
            ));
      check(v[2] >= uncorr_floor, $sformatf(
            "%s: UNCORR_WORDS %0d below %0d", when, v[2], uncorr_floor));
      check(v[3] >= v[1] && v[4] >= v[3], $sformatf(
            "%s: CORR_SYMS %0d, CORR_BITS %0d against CORR_WORDS %0d", when, v[3], v[4], v[1]));
      if (HISTOGRAM_EN) begin
        check(hist_sum == v[0] - v[2], $sformatf(
              "%s: histogram holds %0d words, %0d not uncorrectable", when, hist_sum, v[0] - v[2]));
        check(hist_sum - v[COUNTER_REGS] == v[1], $sformatf(
              "%s: histogram bins 1..15 hold %0d, CORR_WORDS %0d",
              when,
              hist_sum - v[COUNTER_REGS],
              v[1]
              ));
        check(hist_weighted <= v[3], $sformatf(
              "%s: histogram weight %0d above CORR_SYMS %0d", when, hist_weighted, v[3]));
        for (int i = 0; i < HIST_BINS; i++)
        check(v[COUNTER_REGS+i] > 0, $sformatf("%s: histogram bin %0d empty", when, i));
      end else begin
        check(hist_sum == 0, $sformatf(
              "%s: histogram reads %0d without the histogram", when, hist_sum));
      end
    endtask

    task capture_pairs();
      bit [31:0] low, high, again;

      // High word of another counter and a high read with no low read
      read(REG_WORDS, low);
      check(low == sent_words, "WORDS low read");
      read(REG_CORR_SYMS + 4, high, 1);
      check(high == 0, "high word after a low read of another counter");
      read(REG_HIST + 4, high);
      read(REG_FRAME_ERRS + 4, high, 1);
      check(high == 0, "high word after a high read");

      // A low read between traffic and its high read
      read(REG_CORR_BITS, low);
      env.rx.send(word_with(default_code(), 3));
      sent_words++;
      env.drain();
      read(REG_CORR_BITS + 4, high);
      read(REG_CORR_BITS, again, 1);
      check(again > low, "CORR_BITS did not grow with a corrected word");
    endtask

    task clear_counters();
      write(REG_CTRL, 32'h1, 4'h0);
      check_counters("after CLEAR with no byte strobe");
      write(REG_CTRL, 32'hFFFF_FFFE);
      check_counters("after a CTRL write without bit 0");
      write(REG_CTRL, 32'h1);
      sent_words = 0;
      sent_cuts = 0;
      sent_strays = 0;
      uncorr_floor = 0;
      expect_counters_zero("after CLEAR");
      read_expect(REG_CTRL, 32'h0, "CTRL");
    endtask

    // Writes to read-only and unmapped addresses, decoding of bits 1:0
    task map_checks();
      bit [31:0] data, features;
      bit slverr;
      bit [11:0] unmapped[] = '{
          12'h020,
          12'h02C,
          12'h03C,
          12'h070,
          12'h07C,
          12'h100,
          12'h400,
          12'h800,
          12'hFFC
      };
      read_expect(REG_ID, ID_VALUE, "ID");
      read_expect(REG_FEATURES, env.sb.features(), "FEATURES");
      features = env.sb.features();
      check(features[3:0] == {HISTOGRAM_EN, DETECT_EN, ENCODER_EN, ERASURE_EN},
            "FEATURES model does not follow the build");
      foreach (unmapped[i]) begin
        env.apb.access(0, unmapped[i], '0, 4'h0, data, slverr, i > 0);
        check(slverr && data == 0, $sformatf(
              "read 0x%03h: pslverr %0b data 0x%08h", unmapped[i], slverr, data));
        env.apb.access(1, unmapped[i], 32'hFFFF_FFFF, 4'hF, data, slverr, 1);
        check(slverr, $sformatf("write 0x%03h without pslverr", unmapped[i]));
      end
      env.apb.access(1, REG_ID, 32'h0, 4'hF, data, slverr);
      check(!slverr, "write to ID raised pslverr");
      env.apb.access(1, REG_WORDS, 32'h0, 4'hF, data, slverr, 1);
      check(!slverr, "write to WORDS raised pslverr");
      write(REG_RX_ACTIVE, 32'h0, 4'hF, 1);
      write(REG_TX_ACTIVE, 32'h0, 4'hF, 1);
      write(REG_FEATURES, 32'h0, 4'hF, 1);
      read_expect(REG_ID | 12'h3, ID_VALUE, "ID at offset 3");
      read_expect(REG_FEATURES | 12'h2, env.sb.features(), "FEATURES at offset 2");
      env.read_config();
    endtask

    task illegal(bit [31:0] value, string what);
      bit [31:0] held_value, read_value, status;
      read(REG_RX_CODE, held_value);
      write(REG_RX_CODE, value, 4'hF, 1);
      read(REG_RX_CODE, read_value, 1);
      read(REG_STATUS, status, 1);
      check(read_value == held_value && status[0], $sformatf(
            "illegal code %s taken or not flagged", what));

      // RW1C: a zero or an unstrobed one keeps the flag
      write(REG_STATUS, 32'h0, 4'hF, 1);
      write(REG_STATUS, 32'h1, 4'h0, 1);
      read(REG_STATUS, status, 1);
      check(status[0], $sformatf("CFG_ERR lost after writes without the clear bit (%s)", what));
      write(REG_STATUS, 32'h1, 4'h1, 1);
      read(REG_STATUS, status, 1);
      check(!status[0], "CFG_ERR not cleared by writing 1");
    endtask

    task code_checks();
      acf_code held, taken;

      // Illegal codes leave a pending code in place
      held = code_of(352, 10, 9);
      write(REG_RX_CODE, code_to_reg(held));
      illegal(code_to_reg(code_of(LANES * 5, 5)), "n = 32t (t = 5)");
      illegal(code_to_reg(code_of(LANES * 15, 15)), "n = 32t (t = 15)");
      illegal(code_to_reg(code_of(N_MAX, 0, 0)), "t = 0");
      illegal(32'h0010_0220, "t = 16, which the 4-bit field holds as 0");
      illegal(code_to_reg(code_of(N_MAX + 1, 15)), "n = 545");
      illegal(code_to_reg(code_of(1023, 15)), "n = 1023");
      illegal(code_to_reg(code_of(400, 8, 9)), "limit > t");
      illegal(code_to_reg(code_of(40, 1, 15)), "limit 15 with t = 1");
      if (!DETECT_EN) illegal(code_to_reg(code_of(N_MAX, T_MAX, T_MAX, 1)), "detect-only");
      env.rx.send(word_with(held, 10));
      env.rx.send(word_with(held, 9));
      env.drain();
      read_expect(REG_RX_ACTIVE, code_to_reg(held), "RX_ACTIVE after illegal writes");

      // Address bits 1:0 are ignored on writes too
      write(REG_RX_CODE | 12'h3, code_to_reg(code_of(500, 12)));
      read_expect(REG_RX_CODE, code_to_reg(code_of(500, 12)), "RX_CODE written at offset 3");

      // Byte strobes merge on the stored code
      write(REG_RX_CODE, code_to_reg(default_code()));
      write(REG_RX_CODE, 32'h0000_0000, 4'b0001);
      read_expect(REG_RX_CODE, code_to_reg(code_of(512, 15)), "RX_CODE after a byte 0 write");
      write(REG_RX_CODE, 32'h0008_0000, 4'b0100);
      read_expect(REG_STATUS, 32'h3, "STATUS after a strobed write that left limit above t");
      write(REG_STATUS, 32'h1);
      write(REG_RX_CODE, 32'h0808_FFFF, 4'b1100);
      read_expect(REG_RX_CODE, code_to_reg(code_of(512, 8)), "RX_CODE after a bytes 2 and 3 write");
      write(REG_RX_CODE, 32'h0000_0020, 4'b0001);
      write(REG_RX_CODE, 32'h0000_FD00, 4'b0010);
      read_expect(REG_RX_CODE, code_to_reg(code_of(288, 8)), "RX_CODE after a byte 1 write");
      write(REG_RX_CODE, 32'hFFFF_FFFF, 4'b0000);
      read_expect(REG_STATUS, 32'h2, "STATUS after a write with no byte strobe");
      taken = code_of(288, 8);
      env.rx.send(word_with(taken, 8));
      env.rx.send(word_with(taken, 0));
      env.drain();
      read_expect(REG_RX_ACTIVE, code_to_reg(taken), "RX_ACTIVE after strobed writes");
      if (DETECT_EN) begin
        write(REG_RX_CODE, 32'h8000_0000, 4'b1000);
        read_expect(REG_RX_CODE, code_to_reg(code_of(288, 8, 0, 1)), "RX_CODE with DETECT");
        env.rx.send(word_with(code_of(288, 8, 0, 1), 3));
        sent_words++;
        env.drain();
      end

      // Transmit code: LIMIT and DETECT are not stored
      tx_write(32'h8F0F_0220);
      read_expect(REG_TX_CODE, 32'h000F_0220, "TX_CODE with LIMIT and DETECT written");
      tx_write(32'h0000_0080, 4'b0001);
      read_expect(REG_STATUS, ENCODER_EN ? 32'h5 : 32'h1, "STATUS after TX_CODE n = 640");
      write(REG_STATUS, 32'h1);
      tx_write(32'h0004_0080, 4'b0101);
      read_expect(REG_STATUS, ENCODER_EN ? 32'h5 : 32'h1, "STATUS after TX_CODE n = 640, t = 4");
      write(REG_STATUS, 32'h1);
      tx_write(32'h0004_0000, 4'b0101);
      read_expect(REG_TX_CODE, 32'h0004_0200, "TX_CODE after strobed writes");
      if (ENCODER_EN) begin
        env.txd.send(512, beats_of(512));
        env.drain();
        read_expect(REG_TX_ACTIVE, 32'h0004_0200, "TX_ACTIVE");
      end
      write(REG_RX_CODE, code_to_reg(default_code()));
      tx_write(code_to_reg(make_code(N_MAX, T_MAX, 0)));
      env.rx.send(word_with(default_code(), 0));
      if (ENCODER_EN) env.txd.send(N_MAX, B_MAX);
      env.drain();
      env.read_config();
    endtask

    virtual task run();
      sent_words = 0;
      sent_cuts = 0;
      sent_strays = 0;
      uncorr_floor = 0;

      // Stray beats before the first SOC are not counted
      env.rx.stray(3);
      mixed_traffic(words);
      check_counters("after mixed traffic");
      capture_pairs();
      check_counters("after the capture reads");
      clear_counters();
      mixed_traffic(words / 2);
      check_counters("after traffic following CLEAR");

      map_checks();
      code_checks();
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Finding 1: mixed codes back to back with the pipeline full
  //--------------------------------------------------------------------
  class test_review_mixed extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "review_mixed", 300);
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
      return code_of(n, t, t, DETECT_EN && env.rng.chance(10));
    endfunction

    // Runs words back to back, each code written during the word before
    task run_sequence(acf_code codes[$], int gap_percent);
      acf_code next;
      for (int i = 0; i < codes.size(); i++) begin
        acf_word w;
        acf_code c;
        c = codes[i];
        w = correctable_word(c);
        if (gap_percent > 0 && env.rng.chance(gap_percent)) env.channel.gaps(w, 15, 4);
        next = null;
        if (i + 1 < codes.size()) next = codes[i+1];
        send_then_switch(w, next);
        if (gap_percent > 0 && env.rng.chance(gap_percent / 2)) env.rx.idle(env.rng.range(1, 8));
      end
    endtask

    virtual task run();
      acf_code review[$];
      acf_code stress[$];
      acf_code next;
      review.push_back(code_of(512, 15));
      review.push_back(code_of(512, 15));
      review.push_back(code_of(288, 8));
      review.push_back(code_of(512, 15));
      env.sb.keep_finished = 1;

      // The review case, several times over, all at full error load
      env.set_code(review[0]);
      for (int round = 0; round < 8; round++) begin
        for (int i = 0; i < review.size(); i++) begin
          acf_word w;
          w = word_with(review[i], review[i].t);
          next = review[(i+1)%review.size()];
          send_then_switch(w, next);
        end
      end
      env.drain();
      check_all_clean("review sequence");
      check_codes_taken();
      check_constant_latency("review sequence");
      check(env.sb.finished.size() == 8 * review.size(), "review sequence lost words");

      // Random switching at line rate, then with gaps
      env.sb.finished.delete();
      for (int i = 0; i < words; i++) stress.push_back(random_code());
      env.set_code(stress[0]);
      run_sequence(stress, 0);
      stress.delete();
      for (int i = 0; i < words; i++) stress.push_back(random_code());
      next = stress[0];
      send_then_switch(word_with(env.sb.next_code(), 1), next);
      run_sequence(stress, 30);
      env.drain();
      check_all_clean("random code switching");
      check_codes_taken();
      check_constant_latency("random code switching");
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Finding 2: long words, then a stream of the shortest
  //--------------------------------------------------------------------
  class test_review_queue extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "review_queue", 40);
    endfunction

    virtual task run();
      acf_code seq[$];
      env.sb.keep_finished = 1;
      for (int round = 0; round < 4; round++) begin
        seq.delete();
        seq.push_back(code_of(480, 14));
        seq.push_back(code_of(480, 14));
        seq.push_back(code_of(256, 7));
        repeat (words) seq.push_back(code_of(64, 1));
        env.set_code(seq[0]);
        for (int i = 0; i < seq.size(); i++) begin
          acf_code next;
          next = (i + 1 < seq.size()) ? seq[i+1] : null;
          send_then_switch(word_with(seq[i], (round == 0) ? seq[i].t : env.rng.range(0, seq[i].t)),
                           next);
        end
      end
      env.drain();
      check_all_clean("queue sequence");
      check_codes_taken();
      check_constant_latency("queue sequence");
      check(env.sb.finished.size() == 4 * (words + 3), "queue sequence lost words");
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Finding 6: cut after a long input gap
  //--------------------------------------------------------------------
  class test_review_cut_gap extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "review_cut_gap", 4);
    endfunction

    // The word being cut, its gap and the word that cuts it
    task cut_case(acf_code c, int beats, int gap, bit inner_gaps);
      acf_word cut, next;
      int first;
      acf_exp_word w;
      longint last_in, cut_soc;
      cut = word_with(c, env.rng.range(0, c.t));
      cut.cut_beats = beats;
      if (inner_gaps) env.channel.gaps(cut, 30, 5);
      first = env.sb.finished.size();
      env.rx.send(cut);
      env.rx.idle(gap);
      next = word_with(c, c.detect ? 0 : env.rng.range(0, c.limit));
      env.rx.send(next);
      env.drain();
      if (env.sb.finished.size() < first + 2) begin
        check(0, $sformatf("cut case %s k=%0d: words missing", code_str(c), beats));
        return;
      end
      w = env.sb.finished[first];
      last_in = w.in_cycle[w.k()-1];
      cut_soc = env.sb.finished[first+1].in_cycle[0];
      check(w.cut && w.k() == beats && w.end_cycle == cut_soc - 1 && cut_soc - last_in == gap + 1,
            $sformatf("cut case %s k=%0d: stimulus not as intended", code_str(c), beats));
      check(w.status_seen && w.obs_uncorr && (w.obs_poison == !c.detect) && !w.failed, $sformatf(
            "cut word %s k=%0d not flagged", code_str(c), beats));
      check(w.obs_data.size() == beats, $sformatf("cut word left %0d beats", w.obs_data.size()));
      foreach (w.obs_data[b])
        check(w.obs_data[b] == w.in_data[b], $sformatf("cut word beat %0d not bit-exact", b));
      if (!c.detect && w.out_cycle.size() > 0)
        check(w.out_cycle[0] == cut_soc - 1 - beats + 1 + LATENCY, $sformatf(
              "cut word first beat in %0d, expected V + LATENCY = %0d",
              w.out_cycle[0],
              cut_soc - beats + LATENCY
              ));
      check(!env.sb.finished[first+1].obs_uncorr, "word after the cut not corrected");
    endtask

    virtual task run();
      env.sb.keep_finished = 1;
      env.wait_cycles(2);
      cut_case(default_code(), 5, 200, 0);
      for (int i = 0; i < words; i++) begin
        acf_code c;
        int t;
        t = env.rng.range(1, T_MAX);
        c = code_of(env.rng.range(LANES * t + 1, N_MAX), t);
        env.set_code(c);
        cut_case(c, env.rng.range(1, beats_of(c.n) - 1), 200, 0);
        cut_case(c, env.rng.range(1, beats_of(c.n) - 1), env.rng.range(LATENCY - 4, 300), 1);
      end
      env.set_code(default_code());
      cut_case(default_code(), B_MAX - 1, 200, 0);
      if (DETECT_EN) begin
        env.set_code(code_of(N_MAX, T_MAX, T_MAX, 1));
        cut_case(code_of(N_MAX, T_MAX, T_MAX, 1), 5, 200, 0);
        cut_case(code_of(N_MAX, T_MAX, T_MAX, 1), 1, 200, 1);
        env.set_code(code_of(300, 9, 9));
        cut_case(code_of(300, 9, 9), 5, 200, 0);
      end
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Finding 7: SOC on every beat, then normal traffic
  //--------------------------------------------------------------------
  class test_review_soc_run extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "review_soc_run", 400);
    endfunction

    task soc_run(acf_code c, int count);
      int first;
      first = env.sb.finished.size();
      for (int i = 0; i < count; i++) begin
        acf_word w;
        w = correctable_word(c);
        w.cut_beats = 1;
        env.rx.send(w);
      end
      for (int i = 0; i < 20; i++) env.rx.send(correctable_word(c));
      env.drain();
      check(env.sb.finished.size() == first + count + 20, $sformatf(
            "%0d words left for %0d sent", env.sb.finished.size() - first, count + 20));
      for (int i = first; i < env.sb.finished.size(); i++) begin
        acf_exp_word w;
        w = env.sb.finished[i];
        check(w.seq == env.sb.finished[first].seq + i - first, "words out of order");
        if (i < first + count)
          check(
              w.cut && w.k() == 1 && w.obs_uncorr && w.obs_poison == !c.detect &&
                w.beats_out == 1 && !w.failed,
              $sformatf("one-beat word %0d not cut and flagged", i - first));
        else
          check(!w.cut && !w.failed && (c.detect || !w.obs_uncorr), $sformatf(
                "normal word %0d after the SOC run not decoded", i - first - count));
      end
    endtask

    virtual task run();
      env.sb.keep_finished = 1;
      env.wait_cycles(2);
      soc_run(default_code(), words);
      env.set_code(code_of(LANES * 2 + 1, 2));
      soc_run(code_of(LANES * 2 + 1, 2), words / 2);
      if (DETECT_EN) begin
        env.set_code(code_of(N_MAX, T_MAX, T_MAX, 1));
        soc_run(code_of(N_MAX, T_MAX, T_MAX, 1), words / 4);
      end
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Finding 11: RS(544,514), then a t = 9 code of 12 beats
  //--------------------------------------------------------------------
  class test_review_pair extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "review_pair", 100);
    endfunction

    virtual task run();
      env.sb.keep_finished = 1;
      env.set_code(default_code());
      for (int i = 0; i < words; i++) begin
        acf_code pair;
        pair = code_of(LANES * 11 + 1 + i % LANES, 9);
        send_then_switch(correctable_word(default_code()), pair);
        send_then_switch(correctable_word(pair), default_code());

        // A short pause lets the engines drain, so the next pair meets
        // them the way the first one does
        if (i % 2) env.rx.idle(env.rng.range(1, 8));
      end
      env.drain();
      check_all_clean("pairs");
      check_codes_taken();
      check_constant_latency("pairs");
      check(env.sb.finished.size() == 2 * words, "pairs lost words");
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Finding 12: reset in mid-word, then every counter reads zero
  //--------------------------------------------------------------------
  class test_review_reset_count extends acf_stress_test;
    function new(acf_env env);
      super.new(env, "review_reset_count", 3);
    endfunction

    virtual task run();
      for (int round = 0; round < words; round++) begin
        int seq, beat;
        bit [31:0] frame_errs;
        acf_word cut;

        // Framing errors before the reset
        env.rx.send(word_with(default_code(), 2));
        env.rx.stray(2);
        cut = word_with(default_code(), 0);
        cut.cut_beats = 4;
        env.rx.send(cut);
        env.rx.send(word_with(default_code(), 1));
        env.drain();
        read(REG_FRAME_ERRS, frame_errs);
        check(frame_errs == 3, $sformatf("FRAME_ERRS %0d before reset, expected 3", frame_errs));

        // Reset inside a word, its remaining beats still coming
        beat = (round == 0) ? 1 : (round == 1) ? B_MAX - 3 : env.rng.range(1, B_MAX - 3);
        seq  = env.sb.rx_seq;
        fork
          repeat (3) env.rx.send(word_with(default_code(), env.rng.range(0, T_MAX)));
          begin
            while (env.sb.rx_seq <= seq + 2) @(negedge env.rx_in_vif.clk);
            repeat (beat - 1) @(negedge env.rx_in_vif.clk);
            reset_dut(1);
          end
        join
        expect_quiet(LATENCY + 2 * B_MAX, "after the mid-word reset");
        expect_counters_zero("after the mid-word reset");
        env.rx.send(word_with(default_code(), 3));
        env.drain();
      end
      finish_run();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Counter reads around the cycle a word or stray beat shows
  //--------------------------------------------------------------------
  localparam int KIND_CORRECTED = 0;
  localparam int KIND_UNCORRECTABLE = 1;
  localparam int KIND_DETECT_ERRORS = 2;
  localparam int KIND_DETECT_CLEAN = 3;
  localparam int KIND_CUT = 4;
  localparam int KIND_STRAY = 5;
  localparam int KINDS = 6;

  localparam int ROLE_WORDS = 0;
  localparam int ROLE_UNCORR_WORDS = 1;
  localparam int ROLE_CORR_SYMS = 2;
  localparam int ROLE_FRAME_ERRS = 3;
  localparam int ROLE_HIST = 4;
  localparam int ROLES = 5;

  // Reads complete at reference + 0 .. 4, where the reference is a word's
  // status cycle or the cycle after a stray beat. From offset 3 on they
  // include the event.
  localparam int OFFSETS = 5;
  localparam int SHOWN_OFFSET = 3;
  localparam int PROBE_READS = 3;
  localparam int PROBE_TRIES = 3;

  class test_counter_timing extends acf_stress_test;
    string kind_names[KINDS] = '{
        "corrected",
        "uncorrectable",
        "detect-only with errors",
        "detect-only clean",
        "cut",
        "stray beat"
    };
    string role_names[ROLES] = '{"WORDS", "UNCORR_WORDS", "CORR_SYMS", "FRAME_ERRS", "HIST"};
    int hits[KINDS][ROLES][OFFSETS][2];
    int probes;

    function new(acf_env env);
      super.new(env, "counter_timing", 1);
    endfunction

    function bit kind_present(int kind);
      return DETECT_EN || (kind != KIND_DETECT_ERRORS && kind != KIND_DETECT_CLEAN);
    endfunction

    // Counters that an event of each kind changes
    function bit role_changed(int kind, int role);
      case (kind)
        KIND_CORRECTED:
        return role == ROLE_WORDS || role == ROLE_CORR_SYMS || (role == ROLE_HIST && HISTOGRAM_EN);
        KIND_UNCORRECTABLE, KIND_DETECT_ERRORS:
        return role == ROLE_WORDS || role == ROLE_UNCORR_WORDS;
        KIND_DETECT_CLEAN: return role == ROLE_WORDS || (role == ROLE_HIST && HISTOGRAM_EN);
        KIND_CUT: return role == ROLE_WORDS || role == ROLE_UNCORR_WORDS || role == ROLE_FRAME_ERRS;
        default: return role == ROLE_FRAME_ERRS;
      endcase
    endfunction

    function bit [11:0] role_address(int role, int bin);
      case (role)
        ROLE_WORDS: return REG_WORDS;
        ROLE_UNCORR_WORDS: return REG_UNCORR_WORDS;
        ROLE_CORR_SYMS: return REG_CORR_SYMS;
        ROLE_FRAME_ERRS: return REG_FRAME_ERRS;
        default: return REG_HIST + 8 * bin;
      endcase
    endfunction

    // What the word or stray beat adds to the counter, from the expected status
    function longint unsigned increment(int role, int bin, acf_exp_word w);
      int word_bin;
      if (w == null) return (role == ROLE_FRAME_ERRS) ? 1 : 0;
      word_bin = (w.symbols < HIST_BINS) ? w.symbols : HIST_BINS - 1;
      case (role)
        ROLE_WORDS: return 1;
        ROLE_UNCORR_WORDS: return w.uncorr;
        ROLE_CORR_SYMS: return w.uncorr ? 0 : w.symbols;
        ROLE_FRAME_ERRS: return w.cut;
        default: return HISTOGRAM_EN && !w.uncorr && bin == word_bin;
      endcase
    endfunction

    // Called on a falling edge, returns on the falling edge that drives
    // the given cycle
    task wait_to_drive(longint cycle);
      while (acf_log::cycle + 1 < cycle) @(negedge env.rx_in_vif.clk);
      if (acf_log::cycle + 1 != cycle)
        acf_log::error($sformatf("%s: cycle %0d to drive has passed", name, cycle));
    endtask

    task drive_stray();
      beat_t data;
      for (int i = 0; i < DATA_W; i += 32) data[i+:32] = env.rng.next();
      env.rx_in_vif.valid = 1;
      env.rx_in_vif.soc   = 0;
      env.rx_in_vif.data  = data;
      env.rx_in_vif.erase = lanes_t'(env.rng.next());
      env.rx.release_after_edge();
    endtask

    // The cutting word's SOC follows the cut word's last beat at once
    task drive_cut(acf_word w, acf_word next);
      send_now(w);
      @(negedge env.rx_in_vif.clk);
      send_now(next);
    endtask

    task read_at(longint done, bit [11:0] addr, output bit [31:0] data, output longint cycle);
      bit slverr;
      wait_to_drive(done - 2);
      env.apb.access(0, addr, '0, 4'h0, data, slverr, 1);
      cycle = acf_log::cycle;
      check(env.sb.last_counter_read == cycle, $sformatf(
            "read of 0x%03h completing in cycle %0d not seen by the scoreboard", addr, cycle));
    endtask

    // One event, with a low-word read completing at reference + offset, one
    // before it and the high word after it. The aligned read is a hit when
    // it landed where planned and the counter changed with the event.
    task probe(int kind, int role, int offset, bit waited, output bit hit);
      acf_code code;
      acf_word w, next;
      acf_exp_word expected;
      int bin, gap, reads_before;
      longint start, reference_cycle, aligned, done[PROBE_READS], cycle[PROBE_READS];
      bit [11:0] addr[PROBE_READS];
      bit [31:0] data[PROBE_READS], base;
      longint unsigned delta;

      // Code, then the baseline with nothing in flight
      code = (kind == KIND_DETECT_ERRORS || kind == KIND_DETECT_CLEAN) ?
          code_of(N_MAX, T_MAX, T_MAX, 1) : default_code();
      if (!same_code(code, env.sb.next_code())) env.set_code(code);
      bin = 0;
      case (kind)
        KIND_CORRECTED: begin
          bin = env.rng.range(1, T_MAX);
          w   = word_with(code, bin);
        end
        KIND_UNCORRECTABLE: w = word_with(code, T_MAX + env.rng.range(1, 8));
        KIND_DETECT_ERRORS: w = word_with(code, env.rng.range(1, 2 * T_MAX));
        KIND_DETECT_CLEAN: w = word_with(code, 0);
        KIND_CUT: begin
          w = word_with(code, env.rng.range(0, T_MAX));
          w.cut_beats = env.rng.range(1, B_MAX - 1);
          next = word_with(code, 0);
        end
        default: w = null;
      endcase
      addr[0] = role_address(role, bin);
      read(addr[0], base);
      reads_before = env.sb.counter_reads;
      env.sb.keep_finished = 1;
      env.sb.finished.delete();

      // Reference cycle as the specification times it
      start = acf_log::cycle + 12;
      case (kind)
        KIND_DETECT_ERRORS, KIND_DETECT_CLEAN: reference_cycle = start + B_MAX - 1 + D_BYPASS;
        KIND_CUT: reference_cycle = start + LATENCY + w.cut_beats - 1 + STS_CORRECT_DELAY;
        KIND_STRAY: reference_cycle = start + 1;
        default: reference_cycle = start + LATENCY + B_MAX - 1 + STS_CORRECT_DELAY;
      endcase
      gap = waited ? env.rng.range(1, 4) : 0;
      aligned = reference_cycle + offset;
      done[0] = aligned - 3 - gap;
      done[1] = aligned;
      done[2] = aligned + 3 + gap;
      addr[1] = addr[0];
      addr[2] = addr[0] + 4;

      fork
        begin
          wait_to_drive(start);
          case (kind)
            KIND_STRAY: drive_stray();
            KIND_CUT: drive_cut(w, next);
            default: send_now(w);
          endcase
        end
        for (int i = 0; i < PROBE_READS; i++) read_at(done[i], addr[i], data[i], cycle[i]);
      join
      env.drain();
      env.sb.keep_finished = 0;
      probes++;
      for (int i = 1; i < PROBE_READS; i++)
        check(cycle[i] - cycle[i-1] == 3 + gap, $sformatf(
              "reads completed in cycles %0d and %0d with %0d idle cycles between",
              cycle[i-1],
              cycle[i],
              gap
              ));

      // Actual reference and what the event added
      expected = null;
      foreach (env.sb.finished[i])
        if (w != null && env.sb.finished[i].source == w) expected = env.sb.finished[i];
      if (kind == KIND_STRAY) begin
        check(env.sb.last_stray == start, $sformatf(
              "stray beat driven in cycle %0d, last seen in %0d", start, env.sb.last_stray));
        reference_cycle = env.sb.last_stray + 1;
      end else begin
        check(expected != null && expected.status_seen, $sformatf(
              "%s word finished without a status", kind_names[kind]));
        if (expected == null || !expected.status_seen) begin
          hit = 0;
          return;
        end
        reference_cycle = expected.status_cycle;
      end
      delta = increment(role, bin, expected);
      check(env.sb.counter_reads - reads_before == PROBE_READS, $sformatf(
            "scoreboard checked %0d of %0d reads", env.sb.counter_reads - reads_before, PROBE_READS
            ));

      // Our own check of the low words next to the scoreboard's
      hit = 0;
      for (int i = 0; i < 2; i++) begin
        longint position;
        longint unsigned want;
        position = cycle[i] - reference_cycle;
        want = base + ((position >= SHOWN_OFFSET) ? delta : 0);
        check(data[i] == want[31:0], $sformatf(
              "%s: %s read %0d completing at reference %0d returned %0d, expected %0d",
              kind_names[kind],
              role_names[role],
              i,
              position,
              data[i],
              want
              ));
        if (data[i] == want[31:0] && delta != 0 && position >= 0 && position < OFFSETS) begin
          hits[kind][role][position][waited]++;
          if (i == 1 && position == offset) hit = 1;
        end
      end
      check(data[2] == 0, $sformatf("%s high word reads 0x%08h", role_names[role], data[2]));
    endtask

    function void report_cases();
      int missing;
      missing = 0;
      for (int kind = 0; kind < KINDS; kind++) begin
        if (!kind_present(kind)) continue;
        for (int role = 0; role < ROLES; role++) begin
          string line;
          if (!role_changed(kind, role)) continue;
          line = $sformatf("%-24s %-13s", kind_names[kind], role_names[role]);
          for (int waited = 0; waited < 2; waited++) begin
            line = {line, waited ? "  with wait:" : "  back to back:"};
            for (int offset = 0; offset < OFFSETS; offset++) begin
              line = {line, $sformatf(" %0d", hits[kind][role][offset][waited])};
              if (hits[kind][role][offset][waited] == 0) begin
                missing++;
                acf_log::error($sformatf(
                               "%s: no %s read of %s at reference + %0d%s",
                               name,
                               role_names[role],
                               kind_names[kind],
                               offset,
                               waited ? " with wait" : " back to back"
                               ));
              end
            end
          end
          $display("%s", line);
        end
      end
      check(missing == 0, $sformatf("%0d boundary cases never happened", missing));
      $display("%s: %0d probes", name, probes);
    endfunction

    virtual task run();
      probes = 0;

      // An SOC first, so that stray beats count
      env.rx.send(word_with(default_code(), 0));
      env.drain();

      for (int kind = 0; kind < KINDS; kind++) begin
        if (!kind_present(kind)) continue;
        for (int role = 0; role < ROLES; role++) begin
          if (!role_changed(kind, role)) continue;
          for (int offset = 0; offset < OFFSETS; offset++) begin
            for (int waited = 0; waited < 2; waited++) begin
              bit hit;
              hit = 0;
              for (int attempt = 0; attempt < PROBE_TRIES && !hit; attempt++)
              probe(kind, role, offset, waited, hit);
            end
          end
        end
      end
      env.set_code(default_code());
      report_cases();
      finish_run();
    endtask
  endclass

  function automatic acf_test create_stress_test(string name, acf_env env);
    test_uc6_reset_full uc6_reset;
    test_uc6_counters uc6_counters;
    test_review_mixed review_mixed;
    test_review_queue review_queue;
    test_review_cut_gap review_cut_gap;
    test_review_soc_run review_soc_run;
    test_review_pair review_pair;
    test_review_reset_count review_reset_count;
    test_counter_timing counter_timing;
    case (name)
      "uc6_reset_full": begin
        uc6_reset = new(env);
        return uc6_reset;
      end
      "uc6_counters": begin
        uc6_counters = new(env);
        return uc6_counters;
      end
      "review_mixed": begin
        review_mixed = new(env);
        return review_mixed;
      end
      "review_queue": begin
        review_queue = new(env);
        return review_queue;
      end
      "review_cut_gap": begin
        review_cut_gap = new(env);
        return review_cut_gap;
      end
      "review_soc_run": begin
        review_soc_run = new(env);
        return review_soc_run;
      end
      "review_pair": begin
        review_pair = new(env);
        return review_pair;
      end
      "review_reset_count": begin
        review_reset_count = new(env);
        return review_reset_count;
      end
      "counter_timing": begin
        counter_timing = new(env);
        return counter_timing;
      end
      default: return null;
    endcase
  endfunction

endpackage
