// Lane top-level tests: lanes failing in service and the framing lane

package acf_lane_tests_fault_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;
  import acf_lane_tests_pkg::*;

  // Faults go on the A to B direction, B to A runs clean beside it
  localparam int DIR = END_A;
  localparam int RX = END_B;

  class fault_test extends acf_lane_test;
    int loss;
    acf_lane_scoreboard sb;

    function new(acf_lane_env env, string name);
      super.new(env, name);
      loss = LOSS_MARKERS_RESET;
      sb   = env.scoreboard[DIR];
    endfunction

    function string mode_name(int mode);
      case (mode)
        CH_STUCK0: return "stuck at 0";
        CH_STUCK1: return "stuck at 1";
        CH_NOISE:  return "noise";
        default:   return "normal";
      endcase
    endfunction

    function int delay_of(int r);
      return env.channel[DIR].delay_of(r);
    endfunction

    // Far cycle of the next word the channel puts out
    function longint now_t();
      return env.channel[DIR].now_j();
    endfunction

    // Last receive word that beat t takes bits from
    function longint last_word(longint t, int d);
      return env.channel[DIR].record.last_word(t, d);
    endfunction

    // Beat t on a lane at delay d takes bits from receive word j
    function bit uses_word(longint t, int d, longint j);
      longint first;
      first = (LANE_W * t + d) / LANE_W;
      return j == first || (j == first + 1 && d % LANE_W != 0);
    endfunction

    function void keep_beats();
      sb.keep_beats = 1;
      sb.kept.delete();
    endfunction

    // Both directions carrying traffic, with the receiver of B aligned
    task start_service(int gap_percent = 10, int word_max = 17);
      bring_up_train();
      go_active();
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = gap_percent;
        env.traffic[e].word_max = word_max;
        env.start_traffic(e);
      end
      env.wait_cycles(END_A, AM_PERIOD);
    endtask

    // Wait end_t every beat sent up to far cycle t has been compared
    task wait_compared(longint t);
      longint budget;
      budget = 4 * AM_PERIOD + 4000;
      while (budget > 0 && env.model[DIR].processed < t + 256) begin
        env.wait_cycles(END_A, 16);
        budget -= 16;
      end
      check(budget > 0, $sformatf("model never reached far cycle %0d", t));
    endtask

    // Far end's marker schedule at a beat of its period
    task wait_far_position(int pos);
      while (env.tx[DIR].position_at(env.cycle[DIR]) != pos) env.wait_cycles(DIR, 1);
    endtask

    task clear_causes();
      env.apb_write(RX, REG_CAUSE, 32'h3F);
    endtask

    task read_cause(output bit [31:0] value);
      env.apb_read(RX, REG_CAUSE, value);
    endtask

    task lane_state(int r, output bit [31:0] value);
      env.read_lane(RX, r, REG_LANE_STATE, value);
    endtask

    // Other lanes untouched: nothing erased, changed, lost or repeated
    // among the kept beats
    function void check_hitless(mask_t own, string what);
      longint previous, gaps, erased, changed, others;
      previous = -1;
      gaps = 0;
      erased = 0;
      changed = 0;
      others = 0;
      foreach (sb.kept[i]) begin
        rx_kept_t m;
        m = sb.kept[i];
        if (m.kind != ITEM_BEAT) begin
          others++;
          continue;
        end
        if (previous >= 0 && m.id != previous + 1) gaps++;
        previous = m.id;
        if ((m.erase & ~own) != '0 && erased++ == 0)
          $display(
              "%s: %s: first beat with another lane erased, far cycle %0d, erase 0x%08h",
              name,
              what,
              m.t,
              m.erase
          );
        if ((m.changed & ~m.erase & ~own) != '0) changed++;
      end
      check(sb.kept.size() > 100, $sformatf("%s: only %0d beats kept", what, sb.kept.size()));
      check(gaps == 0 && others == 0, $sformatf(
            "%s: %0d gaps in the beat order, %0d beats not sent", what, gaps, others));
      check(erased == 0, $sformatf("%s: %0d beats with another lane erased", what, erased));
      check(changed == 0, $sformatf("%s: %0d beats with another lane changed", what, changed));
    endfunction

    // Far cycle of the last kept data beat from cycle from on whose lane l
    // erasure equals value, -1 for none; beats counts those past limit
    function longint last_with(int l, bit value, longint from, longint limit, output longint beats,
                               input longint end_t = NEVER);
      longint last;
      last  = -1;
      beats = 0;
      foreach (sb.kept[i]) begin
        rx_kept_t m;
        m = sb.kept[i];
        if (m.kind != ITEM_BEAT || m.t < from || m.t >= end_t) continue;
        if (m.t >= limit) beats++;
        if (m.erase[l] == value && m.t > last) last = m.t;
      end
      return last;
    endfunction

    // Lane l erased within the loss bound of a fault at far cycle from,
    // then in every beat end_t the end of the kept beats
    function void check_erased_after(int l, longint from, string what, longint end_t = NEVER);
      longint last, later;
      real periods;
      last = last_with(l, 0, from, from + (loss + 1) * AM_PERIOD, later, end_t);
      check(later > 0, $sformatf("%s: no beat after the loss bound to judge", what));
      periods = (last < 0) ? 0.0 : real'(last - from + 1) / AM_PERIOD;
      measure({name, " ", what, " detection"}, periods, loss + 1, 0, "marker periods");
    endfunction

    // Lane l back and unerased within 4 periods of far cycle from
    function void check_back_after(int l, longint from, real bound, string what);
      longint last, later;
      real periods;
      last = last_with(l, 1, from, from + longint'(bound * AM_PERIOD), later);
      check(later > 0, $sformatf("%s: no beat after the relock bound to judge", what));
      periods = (last < 0) ? 0.0 : real'(last - from + 1) / AM_PERIOD;
      measure({name, " ", what, " relock"}, periods, bound, 0, "marker periods");
    endfunction

    task check_cause_set(bit [31:0] cause, string what);
      bit [31:0] value;
      read_cause(value);
      check((value & cause) != 0, $sformatf("%s: CAUSE 0x%02h lacks 0x%02h", what, value, cause));
    endtask

    task check_lane_aligned(int r, string what);
      bit [31:0] value;
      lane_state(r, value);
      check((value & LANE_STATE_ALIGNED) != 0, $sformatf(
            "%s: receive lane %0d LANE_STATE 0x%08h, not aligned", what, r, value));
    endtask

    // Stop traffic, drain and judge both directions
    task end_service();
      env.finish();
      for (int d = 0; d < 2; d++) begin
        acf_lane_scoreboard s;
        s = env.scoreboard[d];
        check(s.lost == 0 && s.unexpected == 0, $sformatf(
              "%s: %0d beats lost, %0d unexpected", s.name, s.lost, s.unexpected));
      end
      check_exact(END_B);
    endtask
  endclass

  //--------------------------------------------------------------------
  // A data lane dies in traffic, three ways, without and with PHY flags
  //--------------------------------------------------------------------
  class test_dead extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_dead");
    endfunction

    task round(int mode, bit flagged);
      int l, r, d;
      longint tf, misses, flagged_beats, window;
      string what;
      l = env.rng.range(0, DATA_LANES - 1);
      r = rx_lane_of(DIR, l);
      d = delay_of(r);
      what = $sformatf("%s%s", mode_name(mode), flagged ? " flagged" : "");
      $display("%s: data lane %0d on receive lane %0d at %0d UI dies, %s", name, l, r, d, what);
      clear_causes();
      keep_beats();
      env.wait_cycles(END_A, env.rng.range(AM_PERIOD, 2 * AM_PERIOD));
      tf = now_t();
      env.channel[DIR].set_mode(r, mode);
      window = 4 * AM_PERIOD;
      if (flagged) for (longint j = tf; j < tf + window; j++) env.channel[DIR].flag(r, j);
      env.wait_cycles(END_A, (loss + 3) * AM_PERIOD);
      wait_compared(tf + (loss + 2) * AM_PERIOD);

      check_erased_after(l, tf, what);
      if (flagged) begin
        misses = 0;
        flagged_beats = 0;
        foreach (sb.kept[i]) begin
          rx_kept_t m;
          m = sb.kept[i];
          if (m.kind != ITEM_BEAT || last_word(m.t, d) < tf || m.t >= tf + window - 8) continue;
          flagged_beats++;
          if (!m.erase[l]) misses++;
        end
        check(flagged_beats > 10, $sformatf("%s: only %0d flagged beats", what, flagged_beats));
        measure({name, " ", what, " unerased flagged beats"}, misses, 0, 0, "beats");
      end
      check_hitless(mask_t'(1) << l, what);
      check_cause_set(CAUSE_LANE_LOST, what);
      $display("%s: %s: %0d symbols changed by the channel before erasure", name, what,
               sb.changed_symbols);
      sb.keep_beats = 0;

      // The lane has 4 periods to come back before the next round
      env.channel[DIR].set_mode(r, CH_NORMAL);
      env.wait_cycles(END_A, 5 * AM_PERIOD);
      env.wait_aligned(RX);
    endtask

    virtual task run();
      int modes[3];
      modes = '{CH_STUCK0, CH_STUCK1, CH_NOISE};
      random_skew(DIR, 0, 39);
      start_service();
      foreach (modes[i]) round(modes[i], 0);
      foreach (modes[i]) round(modes[i], 1);
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // A dead lane comes back, without a hit on the others
  //--------------------------------------------------------------------
  class test_recover extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_recover");
    endfunction

    task round(int mode);
      int l, r;
      longint tf, th;
      string what;
      l = env.rng.range(0, DATA_LANES - 1);
      r = rx_lane_of(DIR, l);
      what = mode_name(mode);
      keep_beats();
      env.wait_cycles(END_A, env.rng.range(0, AM_PERIOD));
      tf = now_t();
      env.channel[DIR].set_mode(r, mode);
      env.wait_cycles(END_A, (loss + 2) * AM_PERIOD + env.rng.range(0, AM_PERIOD));
      th = now_t();
      env.channel[DIR].set_mode(r, CH_NORMAL);
      $display("%s: data lane %0d on receive lane %0d %s from far cycle %0d to %0d", name, l, r,
               what, tf, th);
      env.wait_cycles(END_A, 6 * AM_PERIOD);
      wait_compared(th + 5 * AM_PERIOD);
      check_erased_after(l, tf, what, th);
      check_back_after(l, th, 4.0, what);
      check_hitless(mask_t'(1) << l, what);
      check_lane_aligned(r, what);
      sb.keep_beats = 0;
    endtask

    virtual task run();
      random_skew(DIR, 0, 39);
      env.channel[DIR].shuffle();
      start_service();
      round(CH_STUCK0);
      round(CH_NOISE);
      round(CH_STUCK1);
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Slips of one UI and one word in service
  //--------------------------------------------------------------------
  class test_slip extends fault_test;
    int framing;

    function new(acf_lane_env env);
      super.new(env, "lane_fault_slip");
    endfunction

    function bit [3:0] delay_field(bit [31:0] state);
      return state[27:24];
    endfunction

    // A slip that keeps the lane in range: relocked against the same T
    task in_range(int r, int bits);
      int l;
      longint ts;
      bit [31:0] prior, later, lane;
      string what;
      l = int'(env.tx[DIR].labels[env.channel[DIR].source[r]]);
      what = $sformatf("lane %0d slips %0d UI", l, bits);
      lane_state(framing, prior);
      keep_beats();
      env.wait_cycles(END_A, env.rng.range(0, AM_PERIOD));
      ts = now_t();
      env.channel[DIR].slip(r, bits);
      env.wait_cycles(END_A, (loss + 6) * AM_PERIOD);
      wait_compared(ts + (loss + 5) * AM_PERIOD);
      check_back_after(l, ts, loss + 1 + 4, what);
      check_hitless(mask_t'(1) << l, what);
      lane_state(framing, later);
      lane_state(r, lane);
      check(delay_field(prior) == delay_field(later) && (later & LANE_STATE_ALIGNED) != 0,
            $sformatf("%s: framing lane state 0x%08h before, 0x%08h after", what, prior, later));
      check((lane & LANE_STATE_ALIGNED) != 0, $sformatf(
            "%s: LANE_STATE 0x%08h, not aligned", what, lane));
      sb.keep_beats = 0;
    endtask

    // A slip that may or must take the lane out of range
    task out_of_range(int r, int bits, bit must);
      int l;
      longint ts, after_beats, last_clear;
      bit [31:0] lane, cause;
      string what;
      l = int'(env.tx[DIR].labels[env.channel[DIR].source[r]]);
      what = $sformatf(
          "lane %0d slips %0d UI to %0d UI behind the framing lane",
          l,
          bits,
          delay_of(
              r
          ) + bits - delay_of(
              framing
          )
      );
      clear_causes();
      keep_beats();
      env.wait_cycles(END_A, env.rng.range(0, AM_PERIOD));
      ts = now_t();
      env.channel[DIR].slip(r, bits);
      env.wait_cycles(END_A, (loss + 7) * AM_PERIOD);
      wait_compared(ts + (loss + 6) * AM_PERIOD);
      check_hitless(mask_t'(1) << l, what);
      lane_state(r, lane);
      read_cause(cause);
      last_clear =
          last_with(l, 0, ts + (loss + 5) * AM_PERIOD, ts + (loss + 5) * AM_PERIOD, after_beats);
      check(after_beats > 0, $sformatf("%s: no beat to judge", what));
      if (must || (lane & LANE_STATE_ALIGNED) == 0) begin
        check((lane & LANE_STATE_OUT_OF_RANGE) != 0 && (lane & LANE_STATE_ALIGNED) == 0, $sformatf(
              "%s: LANE_STATE 0x%08h, not out of range", what, lane));
        check((cause & CAUSE_SKEW) != 0, $sformatf("%s: CAUSE 0x%02h lacks SKEW", what, cause));
        check(last_clear < 0, $sformatf(
              "%s: lane delivered unerased at far cycle %0d", what, last_clear));
        $display("%s: %s: out of range", name, what);
      end else begin
        check_back_after(l, ts, loss + 1 + 4, what);
        $display("%s: %s: still in range", name, what);
      end
      sb.keep_beats = 0;
    endtask

    virtual task run();
      int lanes[$];
      env.channel[DIR].set_phase(0);
      framing = rx_lane_of(DIR, FRAMING_LABEL);
      for (int r = 0; r < PHYS_LANES; r++) begin
        env.channel[DIR].set_skew(r, env.rng.range(0, 29));
        if (r != framing && int'(env.channel[DIR].source[r]) < DATA_LANES) lanes.push_back(r);
      end
      env.channel[DIR].set_skew(framing, 0);
      for (int i = lanes.size() - 1; i > 0; i--) begin
        int k, v;
        k = env.rng.range(0, i);
        v = lanes[i];
        lanes[i] = lanes[k];
        lanes[k] = v;
      end
      env.channel[DIR].set_skew(lanes[0], 15);
      env.channel[DIR].set_skew(lanes[1], 39);
      env.channel[DIR].set_skew(lanes[2], 20);
      start_service();
      in_range(lanes[0], 1);
      in_range(lanes[0], -1);
      in_range(lanes[0], LANE_W);
      in_range(lanes[0], -LANE_W);
      out_of_range(lanes[1], LANE_W, 0);
      env.channel[DIR].slip(lanes[1], -LANE_W);
      env.wait_cycles(END_A, (loss + 6) * AM_PERIOD);
      out_of_range(lanes[2], 4 * LANE_W, 1);
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // One transmit lane copied onto two receive lanes
  //--------------------------------------------------------------------
  class test_conflict extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_conflict");
    endfunction

    virtual task run();
      int l, m, r, r2, old;
      longint tc, th, wrong, judged;
      bit [31:0] state;
      random_skew(DIR, 0, 39);
      start_service();
      l   = env.rng.range(0, DATA_LANES - 1);
      m   = (l + env.rng.range(1, DATA_LANES - 1)) % DATA_LANES;
      r   = rx_lane_of(DIR, l);
      r2  = rx_lane_of(DIR, m);
      old = env.channel[DIR].source[r2];
      $display("%s: transmit lane %0d also on receive lane %0d (was lane %0d)", name, l, r2, m);
      clear_causes();
      keep_beats();
      tc = now_t();
      env.channel[DIR].set_source(r2, env.channel[DIR].source[r]);
      $display("%s: copied from far cycle %0d", name, tc);
      env.wait_cycles(END_A, 8 * AM_PERIOD);
      wait_compared(tc + 7 * AM_PERIOD);
      wrong  = 0;
      judged = 0;
      foreach (sb.kept[i]) begin
        rx_kept_t k;
        k = sb.kept[i];
        if (k.kind != ITEM_BEAT || k.t < tc + 6 * AM_PERIOD) continue;
        judged++;
        if (!k.erase[l] || !k.erase[m]) wrong++;
      end
      check(judged > 10, $sformatf("only %0d beats judged", judged));
      check(wrong == 0, $sformatf("%0d beats with lane %0d or %0d not erased", wrong, l, m));
      check_hitless((mask_t'(1) << l) | (mask_t'(1) << m), "conflict");
      check_cause_set(CAUSE_CONFLICT, "conflict");
      lane_state(r2, state);
      check((state & LANE_STATE_LOCKED) != 0 && state[13:8] == 6'(l), $sformatf(
            "receive lane %0d LANE_STATE 0x%08h, expected locked on label %0d", r2, state, l));
      sb.keep_beats = 0;

      // Wiring restored
      keep_beats();
      th = now_t();
      env.channel[DIR].set_source(r2, old);
      $display("%s: wiring restored from far cycle %0d", name, th);
      env.wait_cycles(END_A, 8 * AM_PERIOD);
      wait_compared(th + 7 * AM_PERIOD);
      check_back_after(l, th, loss + 1 + 4, "restored");
      check_back_after(m, th, loss + 1 + 4, "restored");
      check_hitless((mask_t'(1) << l) | (mask_t'(1) << m), "restored");
      sb.keep_beats = 0;
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Register restarts at random phases of the period
  //--------------------------------------------------------------------
  class test_restart_phase extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_restart_phase");
    endfunction

    virtual task run();
      real worst;
      random_skew(DIR, 0, 39);
      env.channel[DIR].shuffle();
      start_service(0, 1);
      worst = 0;
      for (int i = 0; i < 10; i++) begin
        acf_lane_scoreboard s;
        realtime from;
        longint budget;
        int pos;
        pos = env.rng.range(0, AM_PERIOD - 1);
        wait_far_position(pos);
        env.restart_rx(RX);
        from = $realtime - env.vif[RX].clk_period / 2.0;
        s = sb;
        s.arm_clean(env.cycle[DIR]);
        budget = 8 * AM_PERIOD;
        while (s.clean_armed && budget > 0) begin
          env.wait_cycles(RX, 1);
          budget--;
        end
        check(!s.clean_armed, $sformatf("restart at beat %0d: no full beat delivered", pos));
        if (!s.clean_armed) begin
          real periods;
          periods = (s.clean_at - from) / env.vif[RX].clk_period / AM_PERIOD;
          if (periods > worst) worst = periods;
          measure($sformatf("%s restart at beat %0d", name, pos), periods, 4, 0, "marker periods");
        end
        s.clean_armed = 0;
        check(env.vif[RX].rx_aligned === 1'b1, $sformatf(
              "restart at beat %0d: rx_aligned low after the first full beat", pos));
        env.wait_cycles(RX, env.rng.range(AM_PERIOD / 2, 2 * AM_PERIOD));
      end
      $display("measure %s worst: %0.3f marker periods", name, worst);
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // PHY flags on single words at every bit offset
  //--------------------------------------------------------------------
  class test_flags extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_flags");
    endfunction

    virtual task run();
      int l, r, framing;
      longint total_wrong;
      env.channel[DIR].set_phase(0);
      random_skew(DIR, 0, 29);
      framing = rx_lane_of(DIR, FRAMING_LABEL);
      env.channel[DIR].set_skew(framing, 5);
      l = env.rng.range(0, DATA_LANES - 1);
      r = rx_lane_of(DIR, l);
      start_service(5);
      total_wrong = 0;
      for (int offset = 0; offset < LANE_W; offset++) begin
        int d;
        longint words[$];
        longint j, first, last, judged, hit, wrong;
        env.channel[DIR].set_skew(r, offset + LANE_W * env.rng.range(0, 2));
        d = delay_of(r);
        env.wait_cycles(END_A, (loss + 2) * AM_PERIOD);
        env.wait_aligned(RX);
        env.wait_cycles(END_A, AM_PERIOD);
        keep_beats();

        // Flags on single words, none touching a marker beat
        j = now_t() + 40;
        first = j;
        while (words.size() < 24) begin
          longint t;
          t = j - d / LANE_W;
          if (env.tx[DIR].position_at(
                  t
              ) >= MARKER_BEATS && env.tx[DIR].position_at(
                  t - 1
              ) >= MARKER_BEATS) begin
            env.channel[DIR].flag(r, j);
            words.push_back(j);
          end
          j += env.rng.range(3, 9);
        end
        last = j;
        env.wait_cycles(END_A, last - now_t() + 64);
        wait_compared(last + 8);

        judged = 0;
        hit = 0;
        wrong = 0;
        foreach (sb.kept[i]) begin
          rx_kept_t m;
          bit expected;
          m = sb.kept[i];
          if (m.kind != ITEM_BEAT || m.t < first - 8 || m.t > last + 8) continue;
          expected = 0;
          foreach (words[w]) if (uses_word(m.t, d, words[w])) expected = 1;
          judged++;
          if (expected) hit++;
          if (m.erase[l] != expected || (m.erase & ~(mask_t'(1) << l)) != '0) begin
            wrong++;
            if (wrong <= 3)
              acf_lane_log::error($sformatf(
                                  "%s: offset %0d, beat of far cycle %0d erase 0x%08h, lane %0d expected %0b",
                                  name,
                                  offset,
                                  m.t,
                                  m.erase,
                                  l,
                                  expected
                                  ));
          end
        end
        $display("%s: lane %0d at %0d UI: %0d beats judged, %0d take bits from a flagged word",
                 name, l, d, judged, hit);
        check(hit >= 10 && judged > hit, $sformatf(
              "offset %0d: %0d flagged beats of %0d judged", offset, hit, judged));
        check(wrong == 0, $sformatf("offset %0d: %0d beats erased wrongly", offset, wrong));
        total_wrong += wrong;
        sb.keep_beats = 0;
      end
      measure({name, " wrongly erased beats"}, total_wrong, 0, 0, "beats");
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Framing lane turned to noise in traffic, then healed
  //--------------------------------------------------------------------
  class test_framing_noise extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_framing_noise");
    endfunction

    task round(int index);
      int rf, d;
      longint tf, th, t, last_bad, stop_t, beats, no_framing_before, no_framing_after;
      longint expect_t[$];
      int expect_kind[$];
      bit expect_soc[$];
      int k;
      bit resumed;
      rf = rx_lane_of(DIR, FRAMING_LABEL);
      d  = delay_of(rf);
      clear_causes();
      env.read_counter(RX, REG_NO_FRAMING, no_framing_before);
      keep_beats();
      env.wait_cycles(END_A, env.rng.range(0, AM_PERIOD));
      tf = now_t();
      env.channel[DIR].set_mode(rf, CH_NOISE);
      env.wait_cycles(END_A, 3 * AM_PERIOD);
      th = now_t();
      env.channel[DIR].set_mode(rf, CH_NORMAL);
      env.wait_cycles(END_A, 8 * AM_PERIOD);
      wait_compared(th + 7 * AM_PERIOD);

      // Framing words as the receiver sees them, from the first one that
      // takes noise: the residual is every DATA_SOC, DATA and undecodable
      // symbol before the second undecodable one within 8 beats
      t = tf - (d + LANE_W - 1) / LANE_W - 1;
      while (last_word(t, d) < tf) t++;
      last_bad = -1000;
      beats = 0;
      stop_t = -1;
      while (t < th && stop_t < 0) begin
        tx_cycle_t x;
        int f;
        x = env.model[DIR].tx_at(t);
        if (x.kind != LINE_MARKER) begin
          beats++;
          f = frame_decode(env.channel[DIR].record.aligned(rf, t, d));
          if (f == FRAME_BAD) begin
            if (beats - last_bad <= 8) stop_t = t;
            else begin
              expect_t.push_back(t);
              expect_kind.push_back(ITEM_ERASED);
              expect_soc.push_back(1);
            end
            last_bad = beats;
          end else if (f == FRAME_DATA || f == FRAME_SOC) begin
            expect_t.push_back(t);
            expect_kind.push_back(-1);
            expect_soc.push_back(f == FRAME_SOC);
          end
        end
        t++;
      end
      check(stop_t >= 0, $sformatf(
            "round %0d: noise never gave two close undecodable symbols", index));
      $display(
          "%s: round %0d: framing noise from far cycle %0d, stop predicted at %0d, healed at %0d, %0d residual beats",
          name, index, tf, stop_t, th, expect_t.size());
      $display("measure %s round %0d stop: %0d beats after the failure", name, index, beats);

      // Delivered beats against the prediction
      k = 0;
      resumed = 0;
      foreach (sb.kept[i]) begin
        rx_kept_t m;
        m = sb.kept[i];
        if (last_word(m.t, d) < tf) continue;
        if (m.t <= stop_t) begin
          if (k < expect_t.size() && m.t == expect_t[k] && m.soc == expect_soc[k] &&
              (expect_kind[k] == ITEM_ERASED) == (m.kind == ITEM_ERASED) &&
              (m.kind != ITEM_ERASED || m.erase == '1))
            k++;
          else
            acf_lane_log::error($sformatf(
                                "%s: round %0d: beat of far cycle %0d (soc %0b, erase 0x%08h) is not the residual beat expected next",
                                name,
                                index,
                                m.t,
                                m.soc,
                                m.erase
                                ));
          continue;
        end
        if (!resumed) begin
          resumed = 1;
          check(m.t >= th && m.soc && m.kind == ITEM_BEAT, $sformatf(
                "round %0d: delivery resumed at far cycle %0d (soc %0b, healed at %0d)",
                index,
                m.t,
                m.soc,
                th
                ));
        end
      end
      check(k == expect_t.size(), $sformatf(
            "round %0d: %0d of %0d residual beats delivered", index, k, expect_t.size()));
      check(resumed, $sformatf("round %0d: delivery never resumed", index));
      check_cause_set(CAUSE_FRAMING_LOST, $sformatf("round %0d", index));
      env.read_counter(RX, REG_NO_FRAMING, no_framing_after);
      check(no_framing_after > no_framing_before, $sformatf(
            "round %0d: NO_FRAMING still %0d", index, no_framing_after));
      sb.keep_beats = 0;
    endtask

    virtual task run();
      random_skew(DIR, 0, 39);
      start_service(10, 6);
      for (int i = 0; i < 3; i++) round(i);
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Undecodable symbols on chosen beats; framing lane lost in a word
  //--------------------------------------------------------------------
  class test_undecodable extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_undecodable");
    endfunction

    // Three bits of the framing word of far cycle t, so that it lies at
    // distance 3 from the symbol sent and at least 3 from the others
    function void spoil(int rf, longint t);
      int bits[$];
      while (bits.size() < 3) begin
        int b;
        b = env.rng.range(0, LANE_W - 1);
        if (!(b inside {bits})) bits.push_back(b);
      end
      foreach (bits[i]) env.channel[DIR].flip_tx(rf, t, bits[i]);
    endfunction

    // Model sure of every lane, so that it follows the next marker checks
    task wait_settled();
      longint budget;
      budget = 12 * AM_PERIOD;
      while (budget > 0 && !env.model[DIR].settled()) begin
        env.wait_cycles(DIR, 8);
        budget -= 8;
      end
      check(budget > 0, "model never settled");
    endtask

    // Wait for a beat of a kind on the far line two cycles ahead
    task wait_kind(int kind, output longint t);
      forever begin
        @(negedge env.vif[DIR].clk);
        if (env.accepted[DIR].size() > 0 && env.accepted[DIR][$].cycle == env.cycle[DIR]) begin
          if (kind == FRAME_SOC && env.accepted[DIR][$].soc) break;
          if (kind == FRAME_DATA && !env.accepted[DIR][$].soc) break;
        end else if (kind == FRAME_IDLE && env.tx[DIR].active && env.tx[DIR].position_at(
                env.cycle[DIR] + TX_LATENCY
            ) >= MARKER_BEATS)
          break;
      end
      t = env.cycle[DIR] + TX_LATENCY;
    endtask

    task part_symbols();
      int rf, kinds[3];
      longint spoiled[$];
      int spoiled_kind[$];
      longint prior, later, last;
      rf = rx_lane_of(DIR, FRAMING_LABEL);
      kinds = '{FRAME_DATA, FRAME_SOC, FRAME_IDLE};
      env.read_counter(RX, REG_UNDECODABLE, prior);
      keep_beats();
      for (int i = 0; i < 12; i++) begin
        longint t;
        wait_kind(kinds[i%3], t);
        spoil(rf, t);
        $display("%s: undecodable framing symbol on the %s beat of far cycle %0d", name,
                 frame_name(kinds[i%3]), t);
        spoiled.push_back(t);
        spoiled_kind.push_back(kinds[i%3]);
        env.wait_cycles(DIR, env.rng.range(20, 60));
      end
      last = spoiled[$];
      env.wait_cycles(END_A, AM_PERIOD);
      wait_compared(last + 64);
      foreach (spoiled[i]) begin
        int found;
        found = 0;
        foreach (sb.kept[k]) begin
          rx_kept_t m;
          m = sb.kept[k];
          if (m.t != spoiled[i]) continue;
          found++;
          check(m.kind == ITEM_ERASED && m.soc && m.erase == '1, $sformatf(
                "%s beat of far cycle %0d with an undecodable symbol came out with soc %0b, erase 0x%08h",
                frame_name(
                    spoiled_kind[i]
                ),
                spoiled[i],
                m.soc,
                m.erase
                ));
        end
        check(found == 1, $sformatf(
              "%s beat of far cycle %0d with an undecodable symbol delivered %0d times",
              frame_name(
                  spoiled_kind[i]
              ),
              spoiled[i],
              found
              ));
      end
      env.read_counter(RX, REG_UNDECODABLE, later);
      check(later - prior == spoiled.size(), $sformatf(
            "UNDECODABLE rose by %0d for %0d symbols", later - prior, spoiled.size()));
      sb.keep_beats = 0;
    endtask

    // Framing lane's sync words spoilt at its next markers end_t it unlocks,
    // starting in the middle of a codeword
    task part_lost();
      int rf, d;
      longint t, marker, lost_t;
      bit resumed;
      rf = rx_lane_of(DIR, FRAMING_LABEL);
      d  = delay_of(rf);
      clear_causes();
      keep_beats();
      for (int round = 0; round < 3; round++) begin
        env.wait_cycles(DIR, 4 * AM_PERIOD);
        wait_settled();
        wait_kind(FRAME_SOC, t);
        env.wait_cycles(DIR, env.rng.range(2, 5));
        marker = env.cycle[DIR] + 8;
        while (env.tx[DIR].position_at(marker) != 0) marker++;
        for (int k = 0; k < loss; k++)
        for (int b = 0; b < 6; b++) env.channel[DIR].flip_tx(rf, marker + k * AM_PERIOD, 2 * b);
        lost_t = marker + (loss - 1) * AM_PERIOD;
        $display("%s: framing markers spoilt from far cycle %0d to %0d", name, marker, lost_t);
        env.wait_cycles(DIR, (loss + 5) * AM_PERIOD);
        wait_compared(lost_t + 4 * AM_PERIOD);
        resumed = 0;
        foreach (sb.kept[i]) begin
          rx_kept_t m;
          m = sb.kept[i];
          if (m.t <= lost_t + MARKER_BEATS || resumed) continue;
          resumed = 1;
          check(m.soc && m.kind == ITEM_BEAT, $sformatf(
                "framing lane lost at far cycle %0d: delivery resumed at %0d without a DATA_SOC",
                lost_t,
                m.t
                ));
        end
        check(resumed, $sformatf("framing lane lost at far cycle %0d: no delivery after", lost_t));
        sb.kept.delete();
      end
      check_cause_set(CAUSE_FRAMING_LOST, "framing lane lost");
      sb.keep_beats = 0;
    endtask

    virtual task run();
      random_skew(DIR, 0, 39);
      start_service(20, 17);
      env.traffic[DIR].word_min = 8;
      part_symbols();
      part_lost();
      end_service();
    endtask
  endclass

  //--------------------------------------------------------------------
  // A failed lane named in REPAIR, slipped one word early, at several
  // restart phases; then a false sync word without a valid label
  //--------------------------------------------------------------------
  class test_slipped_first extends fault_test;
    function new(acf_lane_env env);
      super.new(env, "lane_fault_slipped_first");
    endfunction

    task check_lanes(int failed, string what);
      for (int r = 0; r < PHYS_LANES; r++) begin
        bit [31:0] state;
        lane_state(r, state);
        if (r == failed)
          check((state & LANE_STATE_ALIGNED) == 0, $sformatf(
                "%s: failed receive lane %0d LANE_STATE 0x%08h, aligned", what, r, state));
        else
          check((state & LANE_STATE_ALIGNED) != 0, $sformatf(
                "%s: receive lane %0d LANE_STATE 0x%08h, not aligned", what, r, state));
      end
    endtask

    task part_repair();
      int p, failed, framing_tx, framing;
      bit [31:0] repair;
      labels_t labels;
      int phases[$];
      p = env.rng.range(0, DATA_LANES - 1);
      repair = repair_value('{p});
      labels = repair_labels(repair);
      framing_tx = 0;
      for (int q = 0; q < PHYS_LANES; q++) if (int'(labels[q]) == FRAMING_LABEL) framing_tx = q;
      env.channel[DIR].set_phase(0);
      failed  = rx_lane_of(DIR, p);
      framing = rx_lane_of(DIR, framing_tx);
      for (int r = 0; r < PHYS_LANES; r++) env.channel[DIR].set_skew(r, env.rng.range(11, 50));
      env.channel[DIR].set_skew(framing, 50);
      env.channel[DIR].set_skew(failed, 0);
      $display("%s: failed transmit lane %0d on receive lane %0d at 0 UI, framing lane at 50 UI",
               name, p, failed);

      env.reset_both();
      env.wait_cycles(END_A, 3 * AM_PERIOD);
      env.set_repair(END_A, repair);
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      env.restart_rx(RX);
      env.wait_aligned(RX);
      env.wait_aligned(END_A);
      go_active();
      for (int e = 0; e < 2; e++) env.start_traffic(e);
      env.wait_cycles(END_A, AM_PERIOD);
      check_lanes(failed, "after training");

      phases = '{0, 1, AM_PERIOD - 1, AM_PERIOD - 3, AM_PERIOD / 2};
      phases.push_back(env.rng.range(0, AM_PERIOD - 1));
      foreach (phases[i]) begin
        longint tr, last, later;
        string what;
        what = $sformatf("restart at beat %0d", phases[i]);
        wait_far_position(phases[i]);
        env.restart_rx(RX);
        tr = env.cycle[DIR];
        keep_beats();
        env.wait_cycles(END_A, 5 * AM_PERIOD);
        wait_compared(tr + 4 * AM_PERIOD + 64);
        check(env.vif[RX].rx_aligned === 1'b1, $sformatf("%s: rx_aligned low", what));
        check_lanes(failed, what);
        // every data symbol delivered unerased from 4 periods on
        last  = -1;
        later = 0;
        foreach (sb.kept[k]) begin
          rx_kept_t m;
          m = sb.kept[k];
          if (m.t < tr + 4 * AM_PERIOD) continue;
          later++;
          if (m.kind != ITEM_BEAT || m.erase != '0) last = m.t;
        end
        check(later > 10 && last < 0, $sformatf(
              "%s: %0d beats judged, erased beat at far cycle %0d", what, later, last));
        sb.keep_beats = 0;
      end
    endtask

    // The sync word in a noise lane's data, one period apart, with a label
    // word that fails its check: no lock. With a valid label the same lane
    // locks, which shows the check can see a lock.
    task part_false_sync();
      int spare, r;
      bit [31:0] state;
      longint j;
      spare = PHYS_LANES - 1;
      r = rx_lane_of(DIR, spare);
      env.channel[DIR].set_mode(r, CH_NOISE);
      env.wait_cycles(END_A, (loss + 2) * AM_PERIOD);
      for (int valid = 0; valid < 2; valid++) begin
        bit [19:0] label;
        label = label_word(spare);
        if (!valid) label[8] = ~label[8];
        j = now_t() + 16;
        for (int k = 0; k < 8; k++) begin
          env.channel[DIR].force_word(r, j + k * AM_PERIOD, SYNC_WORD[9:0]);
          env.channel[DIR].force_word(r, j + k * AM_PERIOD + 1, SYNC_WORD[19:10]);
          env.channel[DIR].force_word(r, j + k * AM_PERIOD + 2, label[9:0]);
          env.channel[DIR].force_word(r, j + k * AM_PERIOD + 3, label[19:10]);
        end
        if (!valid) begin
          for (int k = 0; k < 7; k++) begin
            env.wait_cycles(END_A, AM_PERIOD);
            lane_state(r, state);
            check((state & LANE_STATE_LOCKED) == 0, $sformatf(
                  "false sync without a label: receive lane %0d locked, LANE_STATE 0x%08h", r, state
                  ));
          end
          env.wait_cycles(END_A, 2 * AM_PERIOD);
        end else begin
          bit locked;
          locked = 0;
          for (int k = 0; k < 7 && !locked; k++) begin
            env.wait_cycles(END_A, AM_PERIOD);
            lane_state(r, state);
            locked = (state & LANE_STATE_LOCKED) != 0;
          end
          check(locked && state[13:8] == 6'(spare), $sformatf(
                "false sync with a valid label: receive lane %0d LANE_STATE 0x%08h, expected a lock on label %0d",
                r,
                state,
                spare
                ));
        end
      end
      env.channel[DIR].set_mode(r, CH_NORMAL);
      env.wait_cycles(END_A, 8 * AM_PERIOD);
    endtask

    virtual task run();
      part_repair();
      part_false_sync();
      end_service();
    endtask
  endclass

  task automatic run_fault_test(input string name, input acf_lane_env env, output bit known);
    acf_lane_test test;
    known = 1;
    case (name)
      "lane_fault_dead": begin
        test_dead t;
        t = new(env);
        test = t;
      end
      "lane_fault_recover": begin
        test_recover t;
        t = new(env);
        test = t;
      end
      "lane_fault_slip": begin
        test_slip t;
        t = new(env);
        test = t;
      end
      "lane_fault_conflict": begin
        test_conflict t;
        t = new(env);
        test = t;
      end
      "lane_fault_slipped_first": begin
        test_slipped_first t;
        t = new(env);
        test = t;
      end
      "lane_fault_restart_phase": begin
        test_restart_phase t;
        t = new(env);
        test = t;
      end
      "lane_fault_flags": begin
        test_flags t;
        t = new(env);
        test = t;
      end
      "lane_fault_framing_noise": begin
        test_framing_noise t;
        t = new(env);
        test = t;
      end
      "lane_fault_undecodable": begin
        test_undecodable t;
        t = new(env);
        test = t;
      end
      default: known = 0;
    endcase
    if (!known) return;
    test.run();
  endtask

endpackage
