// Directed test that reaches every port-level cover point

package acf_top_tests_cover_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_top_tests_pkg::*;
  import acf_top_tests_stress_pkg::*;

  class test_port_scenarios extends acf_stress_test;
    int marked[COVER_POINTS];

    function new(acf_env env);
      super.new(env, "port_scenarios", 3);
    endfunction

    function void mark();
      foreach (marked[i]) marked[i] = acf_port_cover::hits[i];
    endfunction

    // The cover monitor must have seen the scenario since mark()
    function void expect_scenario(int point);
      int count;
      count = acf_port_cover::hits[point] - marked[point];
      check(count > 0, $sformatf("scenario %s never happened", acf_port_cover::names[point]));
      $display("%s: %0d times", acf_port_cover::names[point], count);
    endfunction

    // Full-size words back to back, the code written during the last one.
    // Tasks that wait get variables only, because Verilator crashed when a
    // null literal or a function result went straight to one.
    task rx_change_full(acf_code code);
      acf_code next;
      for (int i = 0; i < LATENCY / B_MAX + 1; i++) begin
        acf_word w;
        w = correctable_word(env.sb.next_code());
        next = null;
        if (i == LATENCY / B_MAX) next = code;
        send_then_switch(w, next);
      end
    endtask

    // Back-to-back encoder words, the code written after the third SOC
    task tx_change_busy(int t);
      int seq;
      seq = env.sb.tx_seq;
      fork
        repeat (6) env.txd.send(N_MAX, B_MAX);
        begin
          while (env.sb.tx_seq < seq + 3) @(negedge env.rx_in_vif.clk);
          env.set_tx_code(N_MAX, t);
        end
      join
    endtask

    virtual task run();
      acf_code full;
      acf_code other;
      acf_code detect;
      acf_code shortened;
      acf_code none;
      acf_word w;
      int tx_before;
      env.sb.keep_finished = 1;
      env.wait_cycles(2);

      // Receive code taken with the pipeline full
      mark();
      full  = default_code();
      other = code_of(528, 7);
      repeat (words) begin
        rx_change_full(other);
        rx_change_full(full);
      end
      env.drain();
      expect_scenario(COVER_RX_CODE_CHANGE_FULL);
      check_codes_taken();

      // Transmit code taken with the encoder busy
      if (ENCODER_EN) begin
        mark();
        tx_before = env.sb.tx_passed;
        repeat (words) begin
          tx_change_busy(8);
          tx_change_busy(T_MAX);
        end
        env.drain();
        expect_scenario(COVER_TX_CODE_CHANGE_BUSY);
        check(env.sb.tx_passed - tx_before == 12 * words, $sformatf(
              "%0d encoder words passed of %0d", env.sb.tx_passed - tx_before, 12 * words));
      end

      // Correct mode to detect-only and back, the next SOC right after
      // the last beat
      if (DETECT_EN) begin
        mark();
        detect = code_of(N_MAX, T_MAX, T_MAX, 1);
        repeat (words) begin
          w = correctable_word(full);
          send_then_switch(w, detect);
          w = word_with(detect, env.rng.range(0, 2));
          send_then_switch(w, detect);
          w = word_with(detect, 0);
          send_then_switch(w, full);
          w = correctable_word(full);
          none = null;
          send_then_switch(w, none);
        end
        env.drain();
        expect_scenario(COVER_CORRECT_TO_DETECT);
        expect_scenario(COVER_DETECT_TO_CORRECT);
        check_codes_taken();
      end

      // More erasures than 2 * T_MAX on a complete word
      mark();
      repeat (words) begin
        w = word_with(full, 0, 2 * T_MAX + 1);
        env.rx.send(w);
      end
      env.drain();
      expect_scenario(COVER_ERASURES_OVER_LIMIT);

      // Erasure flags on every pad lane of a shortened code
      mark();
      env.sb.finished.delete();
      shortened = code_of(100, 3);
      env.set_code(shortened);
      repeat (words) begin
        w = word_with(shortened, env.rng.range(0, 3));
        w.pad_erase = '1;
        env.rx.send(w);
      end
      env.set_code(full);
      env.drain();
      expect_scenario(COVER_PAD_LANE_ERASURE);
      check_all_clean("pad-lane erasure flags");

      // Reset in the middle of a word with words in flight
      mark();
      repeat (words) begin
        int seq;
        seq = env.sb.rx_seq;
        fork
          repeat (4) begin
            acf_word next;
            next = correctable_word(full);
            env.rx.send(next);
          end
          begin
            while (env.sb.rx_seq < seq + 3) @(negedge env.rx_in_vif.clk);
            repeat (env.rng.range(2, B_MAX - 2)) @(negedge env.rx_in_vif.clk);
            reset_dut(2);
          end
        join
        env.drain();
        expect_quiet(LATENCY + 2 * B_MAX, "after the mid-word reset");
      end
      expect_scenario(COVER_RESET_MID_WORD);
      w = correctable_word(full);
      env.rx.send(w);
      env.drain();
      env.read_counters();
      finish_run();
    endtask
  endclass

  function automatic acf_test create_cover_test(string name, acf_env env);
    test_port_scenarios scenarios;
    case (name)
      "port_scenarios": begin
        scenarios = new(env);
        return scenarios;
      end
      default: return null;
    endcase
  endfunction

endpackage
