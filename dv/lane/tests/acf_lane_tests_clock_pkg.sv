// Lane clock tests: frequency offsets, resets of one end and stopped clocks

package acf_lane_tests_clock_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;
  import acf_lane_tests_pkg::*;

  class acf_lane_clock_test extends acf_lane_test;
    function new(acf_lane_env env, string name);
      super.new(env, name);
    endfunction

    // Far clock of direction d off by ppm (positive: the transmitter is
    // fast), by changing the receiver's clk
    function void far_offset(int d, real ppm);
      env.set_clock(1 - d, env.vif[d].clk_period * (1.0 + ppm * 1.0e-6));
    endfunction

    function void equal_clocks();
      env.set_clock(END_B, env.vif[END_A].clk_period);
    endfunction

    // Traffic of one direction only, until the given beats are sent
    task one_way(int d, longint beats, int gap_percent, int word_max);
      longint start, budget;
      env.traffic[d].gap_percent = gap_percent;
      env.traffic[d].word_max = word_max;
      start = env.traffic[d].taken;
      env.start_traffic(d, beats);
      budget = beats * 4 + 8 * AM_PERIOD;
      while (budget > 0 && !env.traffic_idle(
          d
      )) begin
        env.wait_cycles(d, 256);
        budget -= 256;
      end
      check(env.traffic[d].taken - start == beats, $sformatf(
            "%s: traffic took %0d beats of %0d", end_name(d), env.traffic[d].taken - start, beats));
    endtask

    // Delivery of direction d since the counts were cleared, all exact
    function void check_direction(int d, longint sent_before, longint erased_per_beat = 0);
      acf_lane_scoreboard s;
      s = env.scoreboard[d];
      check(s.lost == 0 && s.unexpected == 0, $sformatf(
            "%s: %0d beats lost, %0d unexpected", s.name, s.lost, s.unexpected));
      check(s.matched_beats == env.tx[d].beats_sent - sent_before, $sformatf(
            "%s: %0d beats delivered of %0d",
            s.name,
            s.matched_beats,
            env.tx[d].beats_sent - sent_before
            ));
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

    task read_low(int e, bit [11:0] addr, output longint value);
      env.read_counter(e, addr, value);
    endtask

    // Cycles of end e's clk until rx_aligned is high, -1 past the budget
    task cycles_to_aligned(int e, longint budget, output longint cycles);
      cycles = 0;
      while (env.vif[e].rx_aligned !== 1'b1 && cycles <= budget) begin
        env.wait_cycles(e, 1);
        cycles++;
      end
      if (cycles > budget) cycles = -1;
    endtask

    // Next far cycle, at least lead cycles ahead, that holds marker beat 0
    function longint next_marker(int d, int lead);
      longint t;
      t = env.cycle[d] + lead;
      while (env.tx[d].position_at(t) != 0) t++;
      return t;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // 10^6 beats with the far clock 1,000 ppm fast or slow at the default
  // marker period
  //--------------------------------------------------------------------
  class test_ppm extends acf_lane_clock_test;
    bit fast;
    longint beats;

    function new(acf_lane_env env, string name);
      super.new(env, name);
      fast = (name == "lane_clock_ppm_fast");
      if (!$value$plusargs("BEATS=%d", beats)) beats = 1_000_000;
    endfunction

    virtual task run();
      longint sent, value, cycles_before;
      realtime started;
      bit [31:0] cause;
      acf_lane_scoreboard s;
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      env.channel[END_A].set_phase(env.rng.range(0, 9));
      env.channel[END_B].set_phase(env.rng.range(0, 9));
      far_offset(END_A, fast ? 1000.0 : -1000.0);
      $display("%s: A to B, far clock %s, A clk %0.6f ns, B clk %0.6f ns, B phase %0.4f ns", name,
               fast ? "+1000 ppm" : "-1000 ppm", env.vif[END_A].clk_period,
               env.vif[END_B].clk_period, env.vif[END_B].rx_clk_delay);
      bring_up_train();
      go_active();

      // Data in every beat the transmitter takes, in the direction under test
      s = env.scoreboard[END_A];
      s.clear_counts();
      s.clear_latency();
      s.clock_period = env.vif[END_B].clk_period;
      s.measure_latency = 1;
      sent = env.tx[END_A].beats_sent;
      started = $realtime;
      cycles_before = env.cycle[END_B];
      one_way(END_A, beats, 0, 17);
      env.finish();
      s.measure_latency = 0;
      $display("measure %s run: %0d beats in %0d receive cycles, %0.1f us simulated", name,
               env.tx[END_A].beats_sent - sent, env.cycle[END_B] - cycles_before,
               ($realtime - started) / 1000.0);
      $display("measure %s latency: %0.3f to %0.3f cycles over %0d beats", name, s.latency_min,
               s.latency_max, s.latency_count);
      check(env.tx[END_A].beats_sent - sent == beats, $sformatf(
            "%0d beats sent of %0d", env.tx[END_A].beats_sent - sent, beats));
      check_direction(END_A, sent);
      check(s.resumes == 0, $sformatf("%s: delivery resumed %0d times", s.name, s.resumes));

      // The FIFO was never full
      env.read_counter(END_B, REG_OVERFLOWS, value);
      measure({name, " overflows"}, value, 0, 0, "beats");
      env.read_counter(END_B, REG_BEATS, value);
      check(value == s.delivered, $sformatf("B: BEATS reads %0d, %0d delivered", value, s.delivered
            ));
      env.apb_read(END_B, REG_CAUSE, cause);
      check((cause & CAUSE_OVERFLOW) == 0, $sformatf("B: CAUSE 0x%02h has OVERFLOW", cause));
      env.apb_read(END_A, REG_CAUSE, cause);
      check((cause & CAUSE_OVERFLOW) == 0, $sformatf("A: CAUSE 0x%02h has OVERFLOW", cause));
    endtask
  endclass

  //--------------------------------------------------------------------
  // The far clock 10% fast: FIFO overflows
  //--------------------------------------------------------------------
  class test_overflow extends acf_lane_clock_test;
    function new(acf_lane_env env);
      super.new(env, "lane_clock_overflow");
    endfunction

    virtual task run();
      longint sent, overflows, beats_counter, skipped, resumes, delivered_before;
      bit [31:0] cause;
      acf_lane_scoreboard s;
      s = env.scoreboard[END_A];
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      bring_up_train();
      go_active();
      one_way(END_A, 2_000, 0, 17);
      env.wait_delivered();
      check_direction(END_A, 0);

      // Overflow window
      s.clear_counts();
      env.tolerate_losses(END_A, 1);
      far_offset(END_A, 100_000.0);
      env.wait_cycles(END_B, 2 * AM_PERIOD);
      one_way(END_A, 20_000, 0, 17);
      env.stop_traffic(END_A);
      env.wait_cycles(END_B, 2 * AM_PERIOD);
      equal_clocks();
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      env.tolerate_losses(END_A, 0);
      env.wait_delivered();
      skipped = s.skipped;
      resumes = s.resumes;
      $display("%s: window delivered %0d beats, passed over %0d, resumed %0d times", name,
               s.delivered, skipped, resumes);
      env.read_counter(END_B, REG_OVERFLOWS, overflows);
      env.read_counter(END_B, REG_BEATS, beats_counter);
      $display("measure %s: OVERFLOWS %0d, beats passed over %0d, resumes %0d", name, overflows,
               skipped, resumes);
      check(overflows > 0, "OVERFLOWS reads 0 with the far clock 10% fast");
      check(overflows <= skipped, $sformatf(
            "OVERFLOWS %0d exceeds the %0d beats not delivered", overflows, skipped));
      check(resumes <= overflows && resumes > 0, $sformatf(
            "%0d resumes after %0d overflows", resumes, overflows));
      check(
          s.unexpected == 0 && s.changed_symbols == 0 && s.fake_beats == 0, $sformatf(
          "%0d unexpected beats, %0d changed symbols in the window", s.unexpected, s.changed_symbols
          ));
      check(beats_counter == 2_000 + s.delivered, $sformatf(
            "BEATS reads %0d, %0d delivered", beats_counter, 2_000 + s.delivered));
      env.apb_read(END_B, REG_CAUSE, cause);
      check((cause & CAUSE_OVERFLOW) != 0, $sformatf("B: CAUSE 0x%02h lacks OVERFLOW", cause));
      env.apb_read(END_A, REG_CAUSE, cause);
      check((cause & CAUSE_OVERFLOW) == 0, $sformatf("A: CAUSE 0x%02h has OVERFLOW", cause));

      // Exact again at equal clocks
      s.clear_counts();
      sent = env.tx[END_A].beats_sent;
      delivered_before = beats_counter;
      traffic(5_000, 0, 17);
      env.finish();
      check_direction(END_A, sent);
      check(s.resumes == 0, $sformatf("delivery resumed %0d times after the window", s.resumes));
      env.read_counter(END_B, REG_OVERFLOWS, beats_counter);
      check(beats_counter == overflows, $sformatf(
            "OVERFLOWS went from %0d to %0d at equal clocks", overflows, beats_counter));
    endtask
  endclass

  //--------------------------------------------------------------------
  // phy_rx_rst_n of one end alone, in mid-traffic and in mid-word
  //--------------------------------------------------------------------
  class test_phy_reset extends acf_lane_clock_test;
    localparam bit [31:0] THRESH_VALUE = 32'h0000_0100;
    bit [31:0] erase_value;

    function new(acf_lane_env env);
      super.new(env, "lane_clock_phy_reset");
    endfunction

    // Reads during the reset end with pslverr after one wait state. The
    // first access phase starts at the fourth edge after the fall, when the
    // clk side is in reset.
    task reads_in_reset(int e, output int reads);
      bit [31:0] rdata, status;
      bit slverr;
      bit [11:0] phy_regs[5];
      phy_regs = '{REG_LANE_STATE, REG_BEATS, REG_LANE_LOSSES, REG_ERASED, REG_OVERFLOWS};
      reads = 0;
      if (env.vif[e].phy_rx_rst_n !== 1'b0) @(negedge env.vif[e].phy_rx_rst_n);
      env.wait_cycles(e, RX_RESET_ENTRY - 1);
      while (env.vif[e].phy_rx_rst_n === 1'b0) begin
        env.apb_access(e, 0, REG_STATUS, '0, '0, status, slverr, 0);
        if (env.vif[e].phy_rx_rst_n !== 1'b0) break;
        check(!slverr && (status & STATUS_RX_RESET) != 0, $sformatf(
              "%s: STATUS 0x%02h in reset", end_name(e), status));
        env.apb_access(e, 0, phy_regs[reads%5], '0, '0, rdata, slverr, 0);
        if (env.vif[e].phy_rx_rst_n !== 1'b0) break;
        check(slverr && rdata == 0 && env.apb[e].last_waits == 1, $sformatf(
              "%s: read of 0x%03h in reset: pslverr %b, data 0x%08h, %0d wait states",
              end_name(
                  e
              ),
              phy_regs[reads%5],
              slverr,
              rdata,
              env.apb[e].last_waits
              ));
        reads++;
      end
    endtask

    // One reset of the receive half of B, measured from its end
    task round(string what, int length);
      longint aligned_cycles, first_cycles, start_beats, losses_before;
      bit first_soc;
      int reads;
      bit [31:0] value;
      fork
        env.reset_phy_rx(END_B, length);
        reads_in_reset(END_B, reads);
      join
      check(reads > 0, $sformatf("%s: no read completed while in reset", what));
      start_beats = env.rx_beats[END_B];
      fork
        cycles_to_aligned(END_B, 8 * AM_PERIOD, aligned_cycles);
        begin
          first_cycles = 0;
          while (env.vif[END_B].rx_out_valid !== 1'b1 && first_cycles <= 8 * AM_PERIOD) begin
            @(negedge env.vif[END_B].clk);
            first_cycles++;
          end
          first_soc = (env.vif[END_B].rx_out_soc === 1'b1);
        end
      join
      measure($sformatf("%s %s aligned", name, what), aligned_cycles < 0 ? 1.0e9 : aligned_cycles,
              4 * AM_PERIOD, 0, "cycles");
      measure($sformatf("%s %s first beat", name, what), first_cycles, 4 * AM_PERIOD, 0, "cycles");
      check(first_soc, $sformatf("%s: first beat after the reset has no codeword start", what));
    endtask

    virtual task run();
      int probe, r;
      longint t, sent[2];
      bit [31:0] value;
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      bring_up_train();
      go_active();

      // Configuration that must survive the receive reset
      erase_value = 32'h0000_0001 << env.rng.range(0, DATA_LANES - 1);
      env.apb_write(END_B, REG_THRESH, THRESH_VALUE);
      env.apb_write(END_B, REG_ERASE, erase_value);
      env.wait_cycles(END_B, ERASE_SETTLE + 20);
      $display("%s: B THRESH 0x%08h, ERASE 0x%08h", name, THRESH_VALUE, erase_value);
      for (int d = 0; d < 2; d++) begin
        env.scoreboard[d].clear_counts();
        sent[d] = env.tx[d].beats_sent;
        env.traffic[d].gap_percent = 10;
        env.traffic[d].word_max = 17;
        env.start_traffic(d);
      end
      env.wait_cycles(END_B, AM_PERIOD + env.rng.range(0, AM_PERIOD));
      round("mid-traffic", 40);

      // Mid-word: after a beat without codeword start at rx_out
      env.wait_cycles(END_B, 2 * AM_PERIOD);
      do
        @(posedge env.vif[END_B].clk);
      while (!(env.vif[END_B].rx_out_valid === 1'b1 && env.vif[END_B].rx_out_soc === 1'b0));
      round("mid-word", 60);
      env.wait_cycles(END_B, 2 * AM_PERIOD);

      // THRESH in force: a single bit error in a data lane's sync word is a
      // bad marker at tolerance 0, and one bad marker unlocks the lane
      probe = env.rng.range(0, DATA_LANES - 1);
      r = rx_lane_of(END_A, probe);
      t = next_marker(END_A, 100);
      env.channel[END_A].flip_tx(r, t, env.rng.range(0, LANE_W - 1));
      $display("%s: one bit of the sync word of A's cycle %0d flipped on lane %0d", name, t, r);
      while (env.cycle[END_A] < t + 3 * AM_PERIOD) env.wait_cycles(END_A, 1);
      env.read_lane(END_B, r, REG_LANE_LOSSES, value);
      check(value == 1, $sformatf(
            "B: lane %0d lost lock %0d times after one sync bit error, expected 1 with THRESH 0x%03h",
            r,
            value,
            THRESH_VALUE
            ));
      check(env.model[END_A].losses[r] == 1, "model did not unlock the lane");
      env.read_lane(END_B, r, REG_LANE_BAD_MARKERS, value);
      check(value == 1, $sformatf("B: lane %0d counted %0d bad markers, expected 1", r, value));
      env.apb_read(END_B, REG_THRESH, value);
      check(value == THRESH_VALUE, $sformatf("B: THRESH reads 0x%08h", value));
      env.apb_read(END_B, REG_ERASE, value);
      check(value == erase_value, $sformatf("B: ERASE reads 0x%08h", value));

      env.finish();
      check_direction(END_B, sent[END_B]);
      begin
        acf_lane_scoreboard s;
        s = env.scoreboard[END_A];
        check(s.lost == 0 && s.unexpected == 0 && s.fake_beats == 0 && s.changed_symbols == 0,
              $sformatf(
              "%s: %0d lost, %0d unexpected beats, %0d changed symbols",
              s.name,
              s.lost,
              s.unexpected,
              s.changed_symbols
              ));
        check(s.matched_beats > 0 && s.erased_symbols >= s.matched_beats, $sformatf(
              "%s: %0d erased symbols in %0d beats with ERASE 0x%08h",
              s.name,
              s.erased_symbols,
              s.matched_beats,
              erase_value
              ));
        $display("%s: %0d beats of %0d sent delivered, %0d passed over, %0d resumes", s.name,
                 s.matched_beats, env.tx[END_A].beats_sent - sent[END_A], s.skipped, s.resumes);
      end
    endtask
  endclass

  //--------------------------------------------------------------------
  // rst_n of one end alone in mid-traffic
  //--------------------------------------------------------------------
  class test_block_reset extends acf_lane_clock_test;
    function new(acf_lane_env env);
      super.new(env, "lane_clock_block_reset");
    endfunction

    virtual task run();
      longint own_cycles, fall_cycles, rise_cycles, sent[2], value;
      bit [31:0] word;
      int lost_count;
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      env.channel[END_A].shuffle();
      bring_up_train();
      go_active();
      for (int d = 0; d < 2; d++) begin
        env.traffic[d].gap_percent = 5;
        env.start_traffic(d);
      end
      env.wait_cycles(END_A, AM_PERIOD + env.rng.range(0, AM_PERIOD));
      for (int r = 0; r < PHYS_LANES; r++) begin
        env.read_lane(END_B, r, REG_LANE_LOSSES, word);
        check(word == 0, $sformatf("B: lane %0d lost lock %0d times before the reset", r, word));
      end

      // A resets; its receiver realigns and B loses every lane
      env.tolerate_losses(END_A, 1);
      env.reset_block(END_A, 7);
      fork
        cycles_to_aligned(END_A, 8 * AM_PERIOD, own_cycles);
        begin
          fall_cycles = 0;
          while (env.vif[END_B].rx_aligned === 1'b1 && fall_cycles <= 8 * AM_PERIOD) begin
            env.wait_cycles(END_B, 1);
            fall_cycles++;
          end
          cycles_to_aligned(END_B, 8 * AM_PERIOD, rise_cycles);
        end
      join
      measure({name, " A aligned after its reset"}, own_cycles < 0 ? 1.0e9 : own_cycles,
              4 * AM_PERIOD, 0, "cycles");
      measure({name, " B loses alignment"}, fall_cycles, (LOSS_MARKERS_RESET + 1) * AM_PERIOD, 0,
              "cycles");
      measure({name, " B aligned after its restart"}, rise_cycles < 0 ? 1.0e9 : rise_cycles,
              4 * AM_PERIOD, 0, "cycles");

      // A's registers are at reset values
      env.apb_read(END_A, REG_STATUS, word);
      check((word & STATUS_TX_MODE) == 0, $sformatf("A: STATUS 0x%02h not in TRAIN", word));
      env.read_counter(END_A, REG_OVERFLOWS, value);
      check(value == 0, $sformatf("A: OVERFLOWS reads %0d after reset", value));

      env.set_tx_mode(END_A, 1);
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      env.tolerate_losses(END_A, 0);
      for (int d = 0; d < 2; d++) begin
        env.scoreboard[d].clear_counts();
        sent[d] = env.tx[d].beats_sent;
      end
      env.wait_cycles(END_A, 3 * AM_PERIOD);
      env.finish();
      check(env.scoreboard[END_A].lost == 0 && env.scoreboard[END_A].unexpected == 0,
            "A to B: beats lost after realignment");
      check(env.scoreboard[END_B].lost == 0 && env.scoreboard[END_B].unexpected == 0,
            "B to A: beats lost after realignment");

      // Every lane of B lost lock once, together
      lost_count = 0;
      for (int r = 0; r < PHYS_LANES; r++) begin
        env.read_lane(END_B, r, REG_LANE_LOSSES, word);
        if (word == 1) lost_count++;
        check(word == env.model[END_A].losses[r], $sformatf(
              "B: lane %0d lost lock %0d times, model %0d", r, word, env.model[END_A].losses[r]));
      end
      check(lost_count == PHYS_LANES, $sformatf(
            "B: %0d of %0d lanes lost lock exactly once", lost_count, PHYS_LANES));
      env.apb_read(END_B, REG_CAUSE, word);
      check((word & CAUSE_LANE_LOST) != 0, $sformatf("B: CAUSE 0x%02h lacks LANE_LOST", word));
    endtask
  endclass

  //--------------------------------------------------------------------
  // The far end restarts its marker schedule at several phases
  //--------------------------------------------------------------------
  class test_far_restart extends acf_lane_clock_test;
    function new(acf_lane_env env);
      super.new(env, "lane_clock_far_restart");
    endfunction

    virtual task run();
      int  phases[4];
      real worst;
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      bring_up_train();
      go_active();
      phases = '{1, AM_PERIOD / 3, AM_PERIOD / 2 + 5, AM_PERIOD - 3};
      worst  = 0;
      foreach (phases[i]) begin
        longint fall_cycles, rise_cycles, value_before, value_after;
        realtime fell;
        env.read_counter(END_B, REG_BEATS, value_before);
        while (env.tx[END_A].position_at(env.cycle[END_A]) != phases[i]) env.wait_cycles(END_A, 1);
        env.tolerate_losses(END_A, 1);
        env.reset_block(END_A, 5 + i);
        fall_cycles = 0;
        while (env.vif[END_B].rx_aligned === 1'b1 && fall_cycles <= 8 * AM_PERIOD) begin
          env.wait_cycles(END_B, 1);
          fall_cycles++;
        end
        check(fall_cycles <= (LOSS_MARKERS_RESET + 1) * AM_PERIOD, $sformatf(
              "reset at beat %0d: B still aligned after %0d cycles", phases[i], fall_cycles));
        fell = $realtime;
        fork
          cycles_to_aligned(END_B, 8 * AM_PERIOD, rise_cycles);
          env.set_tx_mode(END_A, 1);
        join
        measure($sformatf("%s at beat %0d", name, phases[i]), rise_cycles < 0 ? 1.0e9 : rise_cycles,
                4 * AM_PERIOD, 0, "cycles");
        if (rise_cycles > worst) worst = rise_cycles;

        // B delivers the restarted end's traffic again
        env.wait_cycles(END_A, 2 * AM_PERIOD);
        env.tolerate_losses(END_A, 0);
        env.scoreboard[END_A].clear_counts();
        one_way(END_A, 500, 0, 9);
        env.wait_delivered();
        check(
            env.scoreboard[END_A].lost == 0 && env.scoreboard[END_A].unexpected == 0 &&
                  env.scoreboard[END_A].matched_beats == 500,
            $sformatf(
            "reset at beat %0d: %0d of 500 beats delivered, %0d lost",
            phases[i],
            env.scoreboard[END_A].matched_beats,
            env.scoreboard[END_A].lost
            ));
        env.read_counter(END_B, REG_BEATS, value_after);
        check(value_after >= value_before + 500, $sformatf(
              "B: BEATS went from %0d to %0d", value_before, value_after));
      end
      $display("measure %s worst: %0.0f cycles of %0d", name, worst, 4 * AM_PERIOD);
      env.finish();
    endtask
  endclass

  //--------------------------------------------------------------------
  // A stopped PHY clock around a read, then a receive reset around a read
  //--------------------------------------------------------------------
  class test_stopped_read extends acf_lane_clock_test;
    // The clk side follows the PHY side's entry into reset through a
    // synchronizer and then leaves at its next edge, about 8 cycles; we
    // allow twice that, counted to the end of the STATUS read that sees it
    localparam int RX_RESET_RESUMED = 16;

    function new(acf_lane_env env);
      super.new(env, "lane_clock_stopped_read");
    endfunction

    // LANE_STATE of a lane as the model sees it: locked, aligned and label
    function bit [31:0] state_expected(int r);
      return LANE_STATE_LOCKED | LANE_STATE_ALIGNED | (32'(env.model[END_B].label[r]) << 8);
    endfunction

    task read_state(int r, output bit [31:0] value, output bit slverr, output int waits);
      bit [31:0] rdata;
      env.apb_write(END_A, REG_LANE_SEL, r);
      env.apb_access(END_A, 0, REG_LANE_STATE, '0, '0, value, slverr, 0);
      waits = env.apb[END_A].last_waits;
    endtask

    // A read whose setup phase is the current clk cycle
    task read_at_once(bit [11:0] addr, output bit [31:0] value, output bit slverr,
                      output int waits);
      virtual acf_lane_if v;
      v = env.vif[END_A];
      while (env.apb[END_A].busy) #(v.clk_period / 50.0);
      env.apb[END_A].busy = 1;
      #(v.clk_period / 200.0);
      v.psel = 1;
      v.penable = 0;
      v.pwrite = 0;
      v.paddr = addr;
      v.pstrb = '0;
      @(posedge v.clk);
      @(negedge v.clk);
      v.penable = 1;
      waits = 0;
      forever begin
        @(posedge v.clk);
        if (v.pready === 1'b1 || waits > 200) break;
        waits++;
      end
      value  = v.prdata;
      slverr = (v.pslverr === 1'b1);
      @(negedge v.clk);
      env.apb[END_A].release_bus();
      env.apb[END_A].busy = 0;
    endtask

    virtual task run();
      int stuck, other, waits, blocked_reads, good_reads;
      bit [31:0] value, status;
      bit slverr;
      longint beats_before, fall, done;

      // A's phy_rx_clk within half a period of B's clk, for stop_clock
      env.set_rx_phase(END_A, env.vif[END_B].clk_period * real'(env.rng.range(5, 45)) / 100.0);
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      bring_up_train();
      go_active();
      traffic(2_000);
      env.wait_delivered();

      // Read of one lane, with B's clk (A's phy_rx_clk) stopped while its
      // request crosses
      stuck = env.rng.range(0, PHYS_LANES - 1);
      other = (stuck + env.rng.range(1, PHYS_LANES - 1)) % PHYS_LANES;
      env.apb_write(END_A, REG_LANE_SEL, stuck);
      fork
        begin
          env.apb_access(END_A, 0, REG_LANE_STATE, '0, '0, value, slverr, 0);
          waits = env.apb[END_A].last_waits;
        end
        begin
          do
          @(posedge env.vif[END_A].clk);
          while (!(env.vif[END_A].psel === 1'b1 && env.vif[END_A].penable === 1'b0));
          env.stop_clock(END_B, 160 * env.vif[END_A].clk_period);
        end
      join_any
      $display("measure %s time-out: %0d wait states", name, waits);
      check(slverr && value == 0, $sformatf(
            "read of lane %0d with the PHY clock stopped: pslverr %b, data 0x%08h",
            stuck,
            slverr,
            value
            ));
      check(waits >= 63 && waits <= 68, $sformatf(
            "read with the PHY clock stopped ended after %0d wait states", waits));
      env.apb_read(END_A, REG_STATUS, status);
      check((status & STATUS_READ_BLOCKED) != 0, $sformatf(
            "STATUS 0x%02h lacks READ_BLOCKED after the time-out", status));
      read_state(other, value, slverr, waits);
      check(slverr && value == 0 && waits == 1, $sformatf(
            "blocked read of lane %0d: pslverr %b, data 0x%08h, %0d wait states",
            other,
            slverr,
            value,
            waits
            ));

      // Clock running again: reads of other lanes end at once with pslverr
      // until the late answer arrives, then return their own values
      blocked_reads = 0;
      good_reads = 0;
      while (env.clock_stopped[END_B]) env.wait_cycles(END_A, 1);
      for (int i = 0; i < 40; i++) begin
        int r;
        r = (other + i) % PHYS_LANES;
        if (r == stuck) continue;
        read_state(r, value, slverr, waits);
        if (slverr) begin
          blocked_reads++;
          check(good_reads == 0 && value == 0 && waits == 1, $sformatf(
                "read of lane %0d ended with pslverr after %0d good reads", r, good_reads));
        end else begin
          good_reads++;
          check((value & 32'h3F03) == state_expected(r), $sformatf(
                "lane %0d LANE_STATE 0x%08h, expected 0x%08h (stopped read was lane %0d)",
                r,
                value,
                state_expected(
                    r
                ),
                stuck
                ));
        end
      end
      $display("%s: %0d reads blocked, %0d answered after the clock restarted", name,
               blocked_reads, good_reads);
      check(good_reads > 0, "no read answered after the clock restarted");
      env.apb_read(END_A, REG_STATUS, status);
      check((status & STATUS_READ_BLOCKED) == 0, $sformatf(
            "STATUS 0x%02h has READ_BLOCKED after the late answer", status));
      read_state(stuck, value, slverr, waits);
      check(!slverr && (value & 32'h3F03) == state_expected(stuck), $sformatf(
            "lane %0d LANE_STATE 0x%08h, expected 0x%08h", stuck, value, state_expected(stuck)));

      // Receive reset in the middle of a read, then a read in its first
      // cycle after it
      env.read_counter(END_A, REG_BEATS, beats_before);
      check(beats_before > 0, "A: BEATS reads 0 before the reset");
      fork
        begin
          env.apb_access(END_A, 0, REG_BEATS, '0, '0, value, slverr, 0);
          done = env.cycle[END_A];
        end
        begin
          do
          @(posedge env.vif[END_A].clk);
          while (!(env.vif[END_A].psel === 1'b1 && env.vif[END_A].penable === 1'b0));
          env.wait_cycles(END_A, 2);
          env.reset_phy_rx(END_A, 12);
        end
        begin
          @(negedge env.vif[END_A].phy_rx_rst_n);
          fall = env.cycle[END_A];
        end
      join

      // Cut in the cycle after the clk side enters reset, at the third or
      // fourth edge after the fall, unless its answer came before
      $display("%s: read under way at the reset: pslverr %b, data 0x%08h, cycle %0d after the fall",
               name, slverr, value, done - fall);
      if (slverr)
        check(value == 0 && done - fall >= RX_RESET_ENTRY && done - fall <= RX_RESET_ENTRY + 1,
              $sformatf(
              "read cut by the receive reset: data 0x%08h, ended %0d cycles after the fall",
              value,
              done - fall
              ));
      else
        check(value >= beats_before[31:0], $sformatf(
              "read answered before the receive reset returned %0d, before it BEATS was %0d",
              value,
              beats_before
              ));

      // Still in reset in the first cycle after the rise
      if (env.vif[END_A].phy_rx_rst_n !== 1'b1) @(posedge env.vif[END_A].phy_rx_rst_n);
      read_at_once(REG_BEATS, value, slverr, waits);
      $display("%s: read in the first cycle after the reset: pslverr %b, data 0x%08h", name,
               slverr, value);
      check(slverr && value == 0 && waits == 1, $sformatf(
            "read in the first cycle after the reset: pslverr %b, data 0x%08h, %0d wait states",
            slverr,
            value,
            waits
            ));
      env.wait_aligned(END_A);
      read_state(other, value, slverr, waits);
      check(!slverr && (value & 32'h3F03) == state_expected(other), $sformatf(
            "lane %0d LANE_STATE 0x%08h after the reset, expected 0x%08h",
            other,
            value,
            state_expected(
                other
            )
            ));

      // Receive reset with the PHY clock stopped. The clk side enters
      // reset but cannot leave it before it has seen the PHY side follow,
      // so RX_RESET stays high until the clock runs again.
      fork
        env.stop_clock(END_B, 200 * env.vif[END_A].clk_period);
        begin
          wait (env.clock_stopped[END_B]);
          env.wait_cycles(END_A, 8);
          env.reset_phy_rx_by_clk(END_A, 12);
          env.wait_cycles(END_A, 16);
          env.apb_read(END_A, REG_STATUS, status);
          check((status & STATUS_RX_RESET) != 0, $sformatf(
                "STATUS 0x%02h after a receive reset with the PHY clock stopped", status));
          env.apb_access(END_A, 0, REG_BEATS, '0, '0, value, slverr, 0);
          check(slverr && value == 0 && env.apb[END_A].last_waits == 1, $sformatf(
                "read after a receive reset with the PHY clock stopped: pslverr %b, data 0x%08h",
                slverr,
                value
                ));
          check(env.clock_stopped[END_B], "PHY clock ran again before the reads");
        end
      join
      begin
        longint resumed, left;
        resumed = env.cycle[END_A];
        do env.apb_read(END_A, REG_STATUS, status);
        while ((status & STATUS_RX_RESET) != 0 && env.cycle[END_A] - resumed < 64);
        left = env.cycle[END_A] - resumed;
        $display("measure %s receive reset left %0d cycles after the PHY clock ran again", name,
                 left);
        check(left <= RX_RESET_RESUMED, $sformatf(
              "receive reset left %0d cycles after the PHY clock ran again", left));
      end
      env.wait_aligned(END_A);
      traffic(2_000);
      env.finish();
      check(
          env.scoreboard[END_A].lost == 0 && env.scoreboard[END_A].unexpected == 0 &&
                env.scoreboard[END_B].lost == 0 && env.scoreboard[END_B].unexpected == 0,
          "beats lost or unexpected");
    endtask
  endclass

  //--------------------------------------------------------------------
  // Dispatch
  //--------------------------------------------------------------------
  task automatic run_clock_test(input string name, input acf_lane_env env, output bit known);
    acf_lane_test test;
    test_ppm ppm;
    test_overflow overflow;
    test_phy_reset phy_reset;
    test_block_reset block_reset;
    test_far_restart far_restart;
    test_stopped_read stopped_read;
    known = 1;
    case (name)
      "lane_clock_ppm_fast", "lane_clock_ppm_slow": begin
        ppm  = new(env, name);
        test = ppm;
      end
      "lane_clock_overflow": begin
        overflow = new(env);
        test = overflow;
      end
      "lane_clock_phy_reset": begin
        phy_reset = new(env);
        test = phy_reset;
      end
      "lane_clock_block_reset": begin
        block_reset = new(env);
        test = block_reset;
      end
      "lane_clock_far_restart": begin
        far_restart = new(env);
        test = far_restart;
      end
      "lane_clock_stopped_read": begin
        stopped_read = new(env);
        test = stopped_read;
      end
      default: known = 0;
    endcase
    if (!known) return;
    test.run();
  endtask

endpackage
