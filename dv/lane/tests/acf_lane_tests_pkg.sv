// Lane top-level tests: bring-up, skew, repair and the targets

package acf_lane_tests_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;

  class acf_lane_test;
    acf_lane_env env;
    string name;

    function new(acf_lane_env env, string name);
      this.env  = env;
      this.name = name;
    endfunction

    virtual task run();
    endtask

    function void check(bit condition, string message);
      acf_lane_log::check(condition, {name, ": ", message});
    endfunction

    // A figure against its target, in a line scripts can find
    function void measure(string what, real value, real target, bit at_least, string unit);
      bit ok;
      string verdict;
      ok = at_least ? (value >= target) : (value <= target);
      verdict = ok ? "met" : "MISSED";
      $display("measure %s: %0.3f %s (target %s %0.3f) %s", what, value, unit,
               at_least ? ">=" : "<=", target, verdict);
      check(ok, $sformatf("%s %0.3f misses its target %0.3f", what, value, target));
    endfunction

    //------------------------------------------------------------------
    // Common steps
    //------------------------------------------------------------------
    // Per-lane skew in [low, high] UI, with both ends of the range used
    function void random_skew(int d, int low, int high);
      int lo_lane, hi_lane;
      lo_lane = env.rng.range(0, PHYS_LANES - 1);
      hi_lane = (lo_lane + env.rng.range(1, PHYS_LANES - 1)) % PHYS_LANES;
      for (int r = 0; r < PHYS_LANES; r++) env.channel[d].set_skew(r, env.rng.range(low, high));
      env.channel[d].set_skew(lo_lane, low);
      env.channel[d].set_skew(hi_lane, high);
    endfunction

    // Receive lane that carries a transmit lane
    function int rx_lane_of(int d, int tx_lane);
      for (int r = 0; r < PHYS_LANES; r++) if (env.channel[d].source[r] == tx_lane) return r;
      return -1;
    endfunction

    function void describe(int d);
      string s;
      s = "";
      for (int r = 0; r < PHYS_LANES; r++)
      s = {s, $sformatf(" %0d<%0d:%0d", r, env.channel[d].source[r], env.channel[d].delay_of(r))};
      $display("%s: receive lane<transmit lane:delay UI%s", env.channel[d].name, s);
    endfunction

    task bring_up_train();
      env.reset_both();
      fork
        env.wait_aligned(END_A);
        env.wait_aligned(END_B);
      join
    endtask

    task go_active();
      fork
        env.set_tx_mode(END_A, 1);
        env.set_tx_mode(END_B, 1);
      join
    endtask

    // Traffic both ways until each end has sent the given beats
    task traffic(longint beats, int gap_percent = 10, int word_max = 17);
      longint start  [2];
      longint budget;
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = gap_percent;
        env.traffic[e].word_max = word_max;
        start[e] = env.traffic[e].taken;
        env.start_traffic(e, beats);
      end
      budget = beats * 4 + 8 * AM_PERIOD;
      while (budget > 0 && !(env.traffic_idle(
          END_A
      ) && env.traffic_idle(
          END_B
      ))) begin
        env.wait_cycles(END_A, 256);
        budget -= 256;
      end
      check(
          env.traffic[END_A].taken - start[END_A] == beats &&
                 env.traffic[END_B].taken - start[END_B] == beats,
          $sformatf(
          "traffic took %0d and %0d beats of %0d",
          env.traffic[END_A].taken - start[END_A],
          env.traffic[END_B].taken - start[END_B],
          beats
          ));
    endtask

    // Every beat each transmitter sent arrived once, in order and exact
    function void check_exact(int d, longint erased_per_beat = 0);
      acf_lane_scoreboard s;
      s = env.scoreboard[d];
      check(s.lost == 0 && s.unexpected == 0, $sformatf(
            "%s: %0d beats lost, %0d unexpected", s.name, s.lost, s.unexpected));
      check(s.matched_beats == env.tx[d].beats_sent, $sformatf(
            "%s: %0d beats delivered of %0d sent", s.name, s.matched_beats, env.tx[d].beats_sent));
      check(s.fake_beats == 0 && s.erased_beats == 0, $sformatf(
            "%s: %0d made-up and %0d erased beats", s.name, s.fake_beats, s.erased_beats));
      check(s.changed_symbols == 0, $sformatf("%s: %0d symbols changed", s.name, s.changed_symbols
            ));
      check(s.erased_symbols == erased_per_beat * s.matched_beats, $sformatf(
            "%s: %0d symbols erased, expected %0d",
            s.name,
            s.erased_symbols,
            erased_per_beat * s.matched_beats
            ));
    endfunction

    // Receive counters of an end against the scoreboard of what it got
    task check_counters(int e, longint erased_per_beat = 0);
      longint value;
      acf_lane_scoreboard s;
      s = env.scoreboard[1-e];
      env.read_counter(e, REG_BEATS, value);
      check(value == s.delivered, $sformatf(
            "%s: BEATS reads %0d, %0d delivered", end_name(e), value, s.delivered));
      env.read_counter(e, REG_ERASED, value);
      check(value == s.erased_symbols, $sformatf(
            "%s: ERASED reads %0d, %0d erasures delivered", end_name(e), value, s.erased_symbols));
      env.read_counter(e, REG_UNDECODABLE, value);
      check(value == 0, $sformatf("%s: UNDECODABLE reads %0d", end_name(e), value));
      env.read_counter(e, REG_OVERFLOWS, value);
      check(value == 0, $sformatf("%s: OVERFLOWS reads %0d", end_name(e), value));
    endtask

    // PRBS error counter of every lane of an end against the model
    task check_prbs(int e, string when);
      for (int r = 0; r < PHYS_LANES; r++) begin
        bit [31:0] value;
        longint low, high;
        env.read_lane(e, r, REG_LANE_PRBS_ERRS, value);
        low  = env.model[1-e].prbs_errors[r];
        high = low + env.model[1-e].prbs_unsure[r];
        check(value >= low && value <= high, $sformatf(
              "%s %s: lane %0d PRBS errors read %0d, expected %0d to %0d",
              end_name(
                  e
              ),
              when,
              r,
              value,
              low,
              high
              ));
      end
    endtask

    task check_cause(int e, bit [31:0] expected, bit [31:0] mask);
      bit [31:0] value;
      env.apb_read(e, REG_CAUSE, value);
      check(
          (value & mask) == (expected & mask), $sformatf(
          "%s: CAUSE 0x%02h, expected 0x%02h under mask 0x%02h", end_name(e), value, expected, mask
          ));
    endtask

    task finish_exact(longint erased_a = 0, longint erased_b = 0);
      env.finish();
      check_exact(END_A, erased_a);
      check_exact(END_B, erased_b);
      fork
        check_counters(END_B, erased_a);
        check_counters(END_A, erased_b);
      join
    endtask
  endclass

  //--------------------------------------------------------------------
  // Bring-up: random skew, reversed and random wiring, PRBS counters in
  // training with and without injected errors, then long traffic
  //--------------------------------------------------------------------
  class test_bringup extends acf_lane_test;
    longint beats;

    function new(acf_lane_env env);
      super.new(env, "lane_bringup");
      if (!$value$plusargs("BEATS=%d", beats)) beats = 100_000;
    endfunction

    // Bit errors on data and spare lanes in training beats still to come
    function int inject_training_errors(int d, int count);
      acf_lane_tx_model x;
      longint now;
      int placed;
      bit used[longint];
      x = env.tx[d];
      now = env.cycle[d];
      placed = 0;
      while (placed < count) begin
        longint t, k;
        int r, b, pos;
        t   = now + 200 + env.rng.range(0, 3 * AM_PERIOD);
        pos = x.position_at(t);
        if (pos < MARKER_BEATS) continue;
        r = env.rng.range(0, PHYS_LANES - 1);
        if (int'(x.labels[env.channel[d].source[r]]) == FRAMING_LABEL) continue;
        b = env.rng.range(0, LANE_W - 1);
        k = (t * 64 + r) * 16 + b;
        if (used.exists(k)) continue;
        used[k] = 1;
        env.channel[d].flip_tx(r, t, b);
        placed++;
      end
      return 3 * AM_PERIOD + 400;
    endfunction

    virtual task run();
      int wait_for;
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      env.channel[END_A].set_phase(env.rng.range(0, 9));
      env.channel[END_B].set_phase(env.rng.range(0, 9));
      env.channel[END_A].reverse();
      env.channel[END_B].shuffle();
      describe(END_A);
      describe(END_B);

      bring_up_train();
      check_prbs(END_A, "in training");
      check_prbs(END_B, "in training");
      for (int e = 0; e < 2; e++)
        for (int r = 0; r < PHYS_LANES; r++)
          check(env.model[e].prbs_errors[r] == 0 && env.model[e].prbs_unsure[r] == 0,
                "model counted PRBS errors on a clean line");

      // Known errors in training, counted exactly
      wait_for = inject_training_errors(END_A, 60);
      void'(inject_training_errors(END_B, 45));
      env.wait_cycles(END_A, wait_for);
      for (int e = 0; e < 2; e++) begin
        longint total;
        total = 0;
        for (int r = 0; r < PHYS_LANES; r++) begin
          total += env.model[e].prbs_errors[r];
          check(env.model[e].prbs_unsure[r] == 0, "PRBS errors in training not known exactly");
        end
        check(total == ((e == END_A) ? 60 : 45), $sformatf(
              "%s: model counts %0d PRBS errors of those injected", env.model[e].name, total));
      end
      check_prbs(END_A, "after injected errors");
      check_prbs(END_B, "after injected errors");

      go_active();
      traffic(beats);
      finish_exact();
      check_cause(END_A, 0, 32'h3F);
      check_cause(END_B, 0, 32'h3F);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Skew of exactly 39 UI, then one lane beyond the range
  //--------------------------------------------------------------------
  class test_skew_max extends acf_lane_test;
    function new(acf_lane_env env);
      super.new(env, "lane_skew_max");
    endfunction

    // Every lane at 0 or 39 UI, the framing lane at the given end
    function void extremes(int d, bit framing_late);
      int framing;
      framing = rx_lane_of(d, FRAMING_LABEL);
      for (int r = 0; r < PHYS_LANES; r++) env.channel[d].set_skew(r, env.rng.chance(50) ? 39 : 0);
      env.channel[d].set_skew(framing, framing_late ? 39 : 0);
      env.channel[d].set_skew((framing + 1) % PHYS_LANES, framing_late ? 0 : 39);
    endfunction

    virtual task run();
      int beyond;
      env.channel[END_B].shuffle();
      extremes(END_A, 1);
      extremes(END_B, 0);
      env.channel[END_A].set_phase(env.rng.range(0, 9));
      env.channel[END_B].set_phase(env.rng.range(0, 9));
      describe(END_A);
      describe(END_B);
      bring_up_train();
      go_active();
      traffic(20_000);
      finish_exact();
      check_cause(END_A, 0, CAUSE_SKEW);
      check_cause(END_B, 0, CAUSE_SKEW);

      // A data lane 55 UI behind the framing lane on A to B
      for (int r = 0; r < PHYS_LANES; r++) env.channel[END_A].set_skew(r, env.rng.range(0, 20));
      env.channel[END_A].set_skew(rx_lane_of(END_A, FRAMING_LABEL), 0);
      beyond = rx_lane_of(END_A, env.rng.range(0, DATA_LANES - 1));
      env.channel[END_A].set_skew(beyond, 55);
      $display("receive lane %0d of A to B is 55 UI behind the framing lane", beyond);
      describe(END_A);
      for (int d = 0; d < 2; d++) env.scoreboard[d].clear_counts();
      begin
        longint sent[2];
        for (int d = 0; d < 2; d++) sent[d] = env.tx[d].beats_sent;
        bring_up_train();
        check(env.model[END_A].lane_out_of_range(beyond),
              "model does not see the lane out of range");
        go_active();
        traffic(20_000);
        env.finish();
        for (int d = 0; d < 2; d++) begin
          acf_lane_scoreboard s;
          s = env.scoreboard[d];
          check(s.lost == 0 && s.unexpected == 0 && s.fake_beats == 0 && s.erased_beats == 0,
                $sformatf("%s: %0d lost, %0d unexpected beats", s.name, s.lost, s.unexpected));
          check(s.matched_beats == env.tx[d].beats_sent - sent[d], $sformatf(
                "%s: %0d beats delivered of %0d",
                s.name,
                s.matched_beats,
                env.tx[d].beats_sent - sent[d]
                ));
          check(s.erased_symbols == ((d == END_A) ? s.matched_beats : 0), $sformatf(
                "%s: %0d symbols erased in %0d beats", s.name, s.erased_symbols, s.matched_beats));
          check(s.changed_symbols == 0, $sformatf("%s: symbols changed", s.name));
        end
      end
      check_cause(END_B, CAUSE_SKEW, CAUSE_SKEW);
      check_cause(END_A, 0, CAUSE_SKEW);
      begin
        bit [31:0] state;
        env.read_lane(END_B, beyond, REG_LANE_STATE, state);
        check((state & 32'h7) == (LANE_STATE_LOCKED | LANE_STATE_OUT_OF_RANGE), $sformatf(
              "B: LANE_STATE of lane %0d is 0x%08h, expected locked and out of range", beyond, state
              ));
      end
    endtask
  endclass

  //--------------------------------------------------------------------
  // Repair: one, then two failed lanes named (the framing lane among
  // them), then three failed with two named
  //--------------------------------------------------------------------
  class test_repair extends acf_lane_test;
    function new(acf_lane_env env);
      super.new(env, "lane_repair");
    endfunction

    function string lanes_text(int lanes[$]);
      string text;
      text = "";
      foreach (lanes[i]) text = {text, (i > 0) ? " " : "", $sformatf("%0d", lanes[i])};
      return text;
    endfunction

    // Kill transmit lanes of a direction, name the first ones in REPAIR of
    // the transmitter, and bring the receiver up again
    task round(int dead_a[$], int named_a, int dead_b[$], int named_b, longint beats);
      longint sent[2];
      int modes[4];
      modes = '{CH_STUCK0, CH_STUCK1, CH_NOISE, CH_STUCK0};
      for (int d = 0; d < 2; d++) begin
        env.channel[d].clear_faults();
        env.scoreboard[d].clear_counts();
      end
      foreach (dead_a[i]) env.channel[END_A].set_mode(rx_lane_of(END_A, dead_a[i]), modes[i]);
      foreach (dead_b[i]) env.channel[END_B].set_mode(rx_lane_of(END_B, dead_b[i]), modes[i+1]);
      $display("%s: dead transmit lanes A %p (%0d named), B %p (%0d named)", name, dead_a, named_a,
               dead_b, named_b);
      env.reset_both();
      env.wait_cycles(END_A, 3 * AM_PERIOD);
      fork
        begin
          int named[$];
          for (int i = 0; i < named_a; i++) named.push_back(dead_a[i]);
          env.set_repair(END_A, repair_value(named));
        end
        begin
          int named[$];
          for (int i = 0; i < named_b; i++) named.push_back(dead_b[i]);
          env.set_repair(END_B, repair_value(named));
        end
      join
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      fork
        env.restart_rx(END_A);
        env.restart_rx(END_B);
      join
      fork
        env.wait_aligned(END_A);
        env.wait_aligned(END_B);
      join
      for (int d = 0; d < 2; d++) sent[d] = env.tx[d].beats_sent;
      go_active();
      traffic(beats);
      env.finish();
      for (int d = 0; d < 2; d++) begin
        acf_lane_scoreboard s;
        int unnamed;
        s = env.scoreboard[d];
        unnamed = (d == END_A) ? dead_a.size() - named_a : dead_b.size() - named_b;
        check(s.lost == 0 && s.unexpected == 0 && s.fake_beats == 0 && s.erased_beats == 0,
              $sformatf("%s: %0d lost, %0d unexpected beats", s.name, s.lost, s.unexpected));
        check(s.matched_beats == env.tx[d].beats_sent - sent[d], $sformatf(
              "%s: %0d beats delivered of %0d",
              s.name,
              s.matched_beats,
              env.tx[d].beats_sent - sent[d]
              ));
        check(s.erased_symbols == unnamed * s.matched_beats, $sformatf(
              "%s: %0d symbols erased in %0d beats with %0d unrepaired lanes",
              s.name,
              s.erased_symbols,
              s.matched_beats,
              unnamed
              ));
        check(s.changed_symbols == 0, $sformatf("%s: symbols changed", s.name));
      end
    endtask

    virtual task run();
      int data_a, data_b, other_a, other_b, third_a, third_b;
      env.channel[END_B].reverse();
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      data_a  = env.rng.range(0, DATA_LANES - 1);
      data_b  = env.rng.range(0, DATA_LANES - 1);
      other_a = (data_a + env.rng.range(1, 20)) % DATA_LANES;
      other_b = (data_b + env.rng.range(1, 20)) % DATA_LANES;
      third_a = (other_a + env.rng.range(1, 5)) % DATA_LANES;
      if (third_a == data_a) third_a = (third_a + 1) % DATA_LANES;
      third_b = (other_b + env.rng.range(1, 5)) % DATA_LANES;
      if (third_b == data_b) third_b = (third_b + 1) % DATA_LANES;

      round({data_a}, 1, {data_b}, 1, 10_000);
      round({data_a, FRAMING_LABEL}, 2, {FRAMING_LABEL, data_b}, 2, 10_000);
      round({data_a, other_a, third_a}, 2, {FRAMING_LABEL, other_b, third_b}, 2, 10_000);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Transmit throughput with input always valid
  //--------------------------------------------------------------------
  class test_throughput extends acf_lane_test;
    function new(acf_lane_env env);
      super.new(env, "lane_throughput");
    endfunction

    // Full periods only: the statistics are read while input is still valid
    virtual task run();
      longint periods[2], low[2], high[2];
      bring_up_train();
      go_active();
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = 0;
        env.start_traffic(e);
      end
      env.wait_cycles(END_A, AM_PERIOD);
      for (int e = 0; e < 2; e++) env.clear_throughput(e);
      env.wait_cycles(END_A, 5 * AM_PERIOD);
      for (int e = 0; e < 2; e++) begin
        periods[e] = env.periods[e];
        low[e] = env.period_min[e];
        high[e] = env.period_max[e];
      end
      for (int e = 0; e < 2; e++) begin
        check(periods[e] >= 3, $sformatf(
              "%s: only %0d full periods measured", end_name(e), periods[e]));
        measure($sformatf("lane_throughput %s min", end_name(e)), low[e], AM_PERIOD - MARKER_BEATS,
                1, "beats per period");
        measure($sformatf("lane_throughput %s max", end_name(e)), high[e], AM_PERIOD - MARKER_BEATS,
                0, "beats per period");
      end
      finish_exact();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Transmit latency, from the line decoded by its markers and labels
  //--------------------------------------------------------------------
  class test_tx_latency extends acf_lane_test;
    function new(acf_lane_env env);
      super.new(env, "lane_tx_latency");
    endfunction

    virtual task run();
      bring_up_train();
      go_active();
      traffic(5_000, 30, 17);
      for (int e = 0; e < 2; e++) begin
        check(env.tx_latency_count[e] >= 5_000, $sformatf(
              "%s: %0d beats decoded from the line", end_name(e), env.tx_latency_count[e]));
        $display("%s: transmit latency %0d to %0d cycles over %0d beats", end_name(e),
                 env.tx_latency_min[e], env.tx_latency_max[e], env.tx_latency_count[e]);
        measure($sformatf("lane_tx_latency %s", end_name(e)), env.tx_latency_max[e], 3, 0,
                "cycles");
        check(env.tx_latency_min[e] == TX_LATENCY && env.tx_latency_max[e] == TX_LATENCY, $sformatf(
              "%s: transmit latency is not %0d cycles", end_name(e), TX_LATENCY));
      end
      finish_exact();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Receive latency at equal clocks, then at +-1000 ppm
  //--------------------------------------------------------------------
  class test_latency extends acf_lane_test;
    function new(acf_lane_env env);
      super.new(env, "lane_latency");
    endfunction

    // B's clk is set ppm away from A's, so each direction sees the far
    // clock fast or slow by that much
    task part(string label, real ppm, bit judge);
      real nominal;
      nominal = env.vif[END_A].clk_period;
      env.set_clock(END_B, nominal * (1.0 + ppm * 1.0e-6));
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      for (int d = 0; d < 2; d++) begin
        env.scoreboard[d].clear_latency();
        env.scoreboard[d].measure_latency = 1;
        env.scoreboard[d].clock_period = env.vif[1-d].clk_period;
      end
      traffic(12_000, 0, 17);
      env.wait_delivered();
      for (int d = 0; d < 2; d++) begin
        acf_lane_scoreboard s;
        s = env.scoreboard[d];
        s.measure_latency = 0;
        check(s.latency_count > 10_000, $sformatf(
              "%s: latency of %0d beats measured", s.name, s.latency_count));
        $display("measure lane_latency %s %s: %0.3f to %0.3f cycles over %0d beats", s.name,
                 (ppm == 0.0) ? label : $sformatf("far clock %0.0f ppm %s", (ppm < 0) ? -ppm : ppm,
                                                  ((ppm > 0) == (d == END_A)) ? "fast" : "slow"),
                 s.latency_min, s.latency_max, s.latency_count);
        if (judge) begin
          measure($sformatf("lane_latency %s", s.name), s.latency_max, 16.0, 0, "cycles");
          measure($sformatf("lane_latency %s spread", s.name), s.latency_max - s.latency_min, 0.01,
                  0, "cycles");
        end
      end
    endtask

    virtual task run();
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      bring_up_train();
      go_active();
      part("equal clocks", 0.0, 1);
      part("B 1000 ppm slow", 1000.0, 0);
      part("B 1000 ppm fast", -1000.0, 0);
      env.set_clock(END_B, env.vif[END_A].clk_period);
      finish_exact();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Alignment time after restarts and resets at several phases
  //--------------------------------------------------------------------
  class test_align_time extends acf_lane_test;
    real worst;

    function new(acf_lane_env env);
      super.new(env, "lane_align_time");
      worst = 0;
    endfunction

    // Wait until the far end's marker schedule is at a beat of its period
    task wait_far_position(int e, int pos);
      while (env.tx[1-e].position_at(env.cycle[1-e]) != pos) env.wait_cycles(1 - e, 1);
    endtask

    // Cycles of end e's clk from now, the end of a restart or reset, to the
    // first beat sent after it that arrives with no symbol erased
    task time_to_clean_beat(int e, string what, realtime from);
      acf_lane_scoreboard s;
      longint budget;
      s = env.scoreboard[1-e];
      s.arm_clean(env.cycle[1-e]);
      budget = 8 * AM_PERIOD;
      while (s.clean_armed && budget > 0) begin
        env.wait_cycles(e, 1);
        budget--;
      end
      check(!s.clean_armed, $sformatf("%s: %s: no full beat delivered", end_name(e), what));
      if (!s.clean_armed) begin
        real cycles;
        cycles = (s.clean_at - from) / env.vif[e].clk_period;
        if (cycles > worst) worst = cycles;
        measure($sformatf("lane_align_time %s %s", end_name(e), what), cycles, 4 * AM_PERIOD, 0,
                "cycles");
      end
      s.clean_armed = 0;
    endtask

    virtual task run();
      int phases[5];
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      env.channel[END_A].shuffle();
      bring_up_train();
      go_active();
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = 0;
        env.traffic[e].word_max = 1;
        env.start_traffic(e);
      end
      env.wait_cycles(END_A, AM_PERIOD);
      phases = '{0, AM_PERIOD / 4 + 3, AM_PERIOD / 2 + 1, 3 * AM_PERIOD / 4 + 2, AM_PERIOD - 2};

      // Register restart of each receiver
      foreach (phases[i]) begin
        int e;
        e = i % 2;
        wait_far_position(e, phases[i]);
        env.restart_rx(e);
        time_to_clean_beat(e, $sformatf("restart at beat %0d", phases[i]),
                           $realtime - env.vif[e].clk_period / 2.0);
      end

      // Reset of the receive half alone
      for (int i = 0; i < 2; i++) begin
        wait_far_position(END_B, phases[i+1]);
        env.reset_phy_rx(END_B, 5);
        time_to_clean_beat(END_B, $sformatf("phy_rx_rst_n at beat %0d", phases[i+1]), $realtime);
      end

      // Reset of the whole block
      wait_far_position(END_A, phases[3]);
      env.reset_block(END_A, 6);
      time_to_clean_beat(END_A, $sformatf("rst_n at beat %0d", phases[3]), $realtime);
      env.set_tx_mode(END_A, 1);

      $display("measure lane_align_time worst: %0.1f cycles of %0d", worst, 4 * AM_PERIOD);
      env.finish();
      for (int d = 0; d < 2; d++)
        check(env.scoreboard[d].lost == 0 && env.scoreboard[d].unexpected == 0, $sformatf(
              "%s: %0d lost, %0d unexpected beats",
              env.scoreboard[d].name,
              env.scoreboard[d].lost,
              env.scoreboard[d].unexpected
              ));
    endtask
  endclass

  //--------------------------------------------------------------------
  // Dispatch
  //--------------------------------------------------------------------
  task automatic run_test(input string name, input acf_lane_env env, output bit known);
    acf_lane_test test;
    test_bringup bringup;
    test_skew_max skew_max;
    test_repair repair;
    test_throughput throughput;
    test_tx_latency tx_latency;
    test_latency latency;
    test_align_time align_time;
    known = 1;
    case (name)
      "lane_bringup": begin
        bringup = new(env);
        test = bringup;
      end
      "lane_skew_max": begin
        skew_max = new(env);
        test = skew_max;
      end
      "lane_repair": begin
        repair = new(env);
        test   = repair;
      end
      "lane_throughput": begin
        throughput = new(env);
        test = throughput;
      end
      "lane_tx_latency": begin
        tx_latency = new(env);
        test = tx_latency;
      end
      "lane_latency": begin
        latency = new(env);
        test = latency;
      end
      "lane_align_time": begin
        align_time = new(env);
        test = align_time;
      end
      default: known = 0;
    endcase
    if (!known) return;
    test.run();
  endtask

endpackage
