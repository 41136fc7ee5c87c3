// Link tests: design review cases and the measured targets

package acf_link_tests_review_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;
  import acf_link_tests_errors_pkg::*;

  //--------------------------------------------------------------------
  // L1: the same flit replayed in back-to-back slots, one copy bad
  //--------------------------------------------------------------------
  class acf_link_double_request extends acf_link_rule_hook;
    int seq;
    bit armed;
    bit done;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (armed && hdr.kind != TYPE_INIT) begin
        armed = 0;
        done = 1;
        hdr.req_valid = 1;
        hdr.req_kind = REQ_SELECTIVE;
        hdr.req_seq = seq;
        f[HDR_W-1:0] = encode_header(hdr);
        return FAULT_FORGE;
      end
      if (!done && hdr.kind != TYPE_INIT && hdr.req_valid && hdr.req_kind == REQ_SELECTIVE &&
          hdr.req_seq == seq)
        armed = 1;
      return FAULT_NONE;
    endfunction
  endclass

  class test_review_l1 extends acf_link_directed;
    int bad_copy;
    acf_link_double_request doubler;

    function new(acf_link_env env, string name, int bad_copy);
      super.new(env, name);
      this.bad_copy = bad_copy;
      doubler = new();
      doubler.seq = 40;
      doubler.armed = 0;
      doubler.done = 0;
      env.channel[END_B].hook = doubler;
    endfunction

    virtual task run();
      env.set_round_trip(200);
      env.set_both(REG_REQ_TIMEOUT, 4000);
      void'(hook[END_A].add(make_rule(FAULT_FLIP, TYPE_PAYLOAD, 40, 40, 1 | (1 << bad_copy))));
      bring_up();
      send_from(END_A, 120);
      finish();
      expect_true(doubler.done, "second request for 40 never forged");
      expect_count(END_A, TX_REPLAYS, 2);
      expect_count(END_B, RX_BAD, 2, 2);
      if (bad_copy == 2)
        expect_true(env.check[END_B].sel_requests[40] == 1, $sformatf(
                    "B asked for 40 %0d times", env.check[END_B].sel_requests[40]));
    endtask
  endclass

  //--------------------------------------------------------------------
  // L2: flits that enter the window while they arrive, during the drain
  // after a filled hole. The round trip is longer than the window covers,
  // and the first flits past it arrive stretched.
  //--------------------------------------------------------------------
  class test_review_l2 extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "review_l2");
    endfunction

    virtual task run();
      acf_link_rule rule;
      env.set_round_trip(RX_FLITS * FLIT_BEATS + 8 * FLIT_BEATS);
      void'(hook[END_A].add(make_rule(FAULT_FLIP, TYPE_PAYLOAD, 100, 100, 1)));
      rule = hook[END_A].add(
          make_rule(FAULT_STRETCH, TYPE_PAYLOAD, 100 + RX_FLITS + 4, 100 + RX_FLITS + 24, 1));
      rule.gap = 3 * FLIT_BEATS / 2;
      bring_up();
      send_from(END_A, 400);
      finish();
      expect_count(END_B, RX_DISCARDS, 1);
      $display("%s: %0d gates the model could not decide exactly", name,
               env.check[END_B].rx.unsure_gates);
    endtask
  endclass

  //--------------------------------------------------------------------
  // L3: the last ack of an idle link is lost
  //--------------------------------------------------------------------
  class acf_link_ack_loss extends acf_link_rule_hook;
    int ack;
    bit done;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (!done && hdr.kind != TYPE_INIT && hdr.ack == ack) begin
        done = 1;
        return FAULT_FLIP;
      end
      return FAULT_NONE;
    endfunction
  endclass

  class test_review_l3 extends acf_link_directed;
    acf_link_ack_loss loss;

    function new(acf_link_env env);
      super.new(env, "review_l3");
      loss = new();
      loss.ack = 9;
      loss.done = 0;
      env.channel[END_B].hook = loss;
    endfunction

    virtual task run();
      env.set_round_trip(100);
      bring_up();
      send_from(END_A, 10);
      env.wait_cycles(3000);
      finish();
      expect_true(loss.done, "the NOP with the last ack was never lost");
      expect_count(END_A, EXPIRIES, 0, 0);
      expect_count(END_A, TX_REPLAYS, 0, 0);
      expect_true(env.check[END_A].base == env.check[END_A].next, "A still holds flits");
      expect_true(env.vif[END_A].retrain_req === 1'b0, "A raised retrain_req");
    endtask
  endclass

  //--------------------------------------------------------------------
  // L4: a NOP past the window after an overflow while the sender is idle
  //--------------------------------------------------------------------
  class test_review_l4 extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "review_l4");
    endfunction

    virtual task run();
      env.set_round_trip(300);
      void'(hook[END_A].add(make_rule(FAULT_FLIP, TYPE_PAYLOAD, 200, 200, 3)));
      bring_up();
      send_from(END_A, 200);
      env.wait_cycles(2000);
      send_from(END_A, 71);
      finish();
      expect_count(END_B, RX_DISCARDS, 1);
      expect_true(env.check[END_B].window_peak() <= RX_FLITS, "window past RX_FLITS");
    endtask
  endclass

  //--------------------------------------------------------------------
  // Measured targets
  //--------------------------------------------------------------------
  class acf_link_measure extends acf_link_test;
    function new(acf_link_env env, string name);
      super.new(env, name);
    endfunction

    function void window_both(longint from, longint to);
      env.check[END_A].measure_window(from, to);
      env.check[END_B].measure_window(from, to);
    endfunction

    // Figures of one window, once the checkers have caught up
    task close_window();
      env.check[END_A].meas_to = env.cycle;
      env.check[END_B].meas_to = env.cycle;
      env.wait_cycles(PROCESS_LAG + 2);
    endtask

    function real delivered_rate(int e);
      acf_link_end_check c;
      c = env.check[e];
      return (c.meas_cycles == 0) ? 0.0 : real'(c.meas_delivered * FLIT_BEATS) / c.meas_cycles;
    endfunction

    function void peaks_clear();
      for (int e = 0; e < 2; e++) begin
        env.check[e].rx.occupancy_peak = 0;
        env.check[e].tx_peak = 0;
      end
    endfunction
  endclass

  // Back to back, one beat per cycle each way
  class test_back_to_back extends acf_link_measure;
    function new(acf_link_env env);
      super.new(env, "back_to_back");
    endfunction

    virtual task run();
      env.set_round_trip(60);
      bring_up();
      traffic_both(TRAFFIC_SATURATED, 2000);
      env.wait_cycles(800);
      window_both(env.cycle, 64'h7FFF_FFFF_FFFF);
      env.wait_cycles(10_000);
      close_window();
      for (int e = 0; e < 2; e++) begin
        acf_link_end_check c;
        c = env.check[e];
        $display("%s: %0d cycles, %0d slots, %0d new, %0d replays, %0d NOPs, %0d in, %0d out",
                 c.name, c.meas_cycles, c.meas_slots, c.meas_new, c.meas_replays, c.meas_nops,
                 c.meas_in_beats, c.meas_delivered);
        measure($sformatf("%s line beats per cycle", c.name),
                real'(c.meas_slots * FLIT_BEATS) / c.meas_cycles, 0.995, 1);
        measure($sformatf("%s protocol beats taken per cycle", c.name),
                real'(c.meas_in_beats) / c.meas_cycles, 0.995, 1);
        measure($sformatf("%s delivered beats per cycle", c.name), delivered_rate(e), 0.995, 1);
        expect_true(c.meas_nops == 0 && c.meas_replays == 0, "slot without new payload");
      end
      finish();
    endtask
  endclass

  // Idle-line latency: single flits whose last protocol beat is swept over
  // the phases of the NOP slots, at one end at a time
  class test_latency extends acf_link_measure;
    localparam int ROUNDS = 4;

    function new(acf_link_env env);
      super.new(env, "latency");
    endfunction

    // The slot grid is fixed while the line is ready, so delaying the start
    // of a flit by 0 to FLIT_BEATS - 1 cycles from a slot's first beat
    // covers every phase
    task sweep_one(int e, int delay);
      virtual acf_link_end_if v;
      v = env.vif[e];
      do @(negedge v.clk); while (!(v.line_tx_valid === 1'b1 && v.line_tx_sof === 1'b1));
      repeat (delay) @(negedge v.clk);
      env.traffic[e].start(TRAFFIC_SATURATED, 1);
      do @(negedge v.clk); while (!env.traffic[e].idle());
      env.wait_cycles(4 * FLIT_BEATS);
    endtask

    virtual task run();
      env.set_round_trip(100);
      for (int e = 0; e < 2; e++) env.check[e].measure_latency = 1;
      bring_up();
      env.wait_cycles(200);
      for (int e = 0; e < 2; e++)
        for (int round = 0; round < ROUNDS; round++)
          for (int delay = 0; delay < FLIT_BEATS; delay++) sweep_one(e, delay);
      finish();

      for (int e = 0; e < 2; e++) begin
        acf_link_end_check c;
        string line;
        int best, worst, missing;
        c = env.check[e];
        line = "";
        best = -1;
        worst = -1;
        missing = 0;
        for (int phase = 0; phase < FLIT_BEATS; phase++) begin
          if (c.phase_samples[phase] == 0) begin
            missing++;
            line = {line, $sformatf(" %0d:-", phase)};
            continue;
          end
          line = {line, $sformatf(" %0d:%0d", phase, c.phase_worst[phase])};
          if (best < 0 || c.phase_worst[phase] < best) best = c.phase_worst[phase];
          if (c.phase_worst[phase] > worst) worst = c.phase_worst[phase];
        end
        c.tx_latency.print();
        c.rx_latency.print();
        $display("%s: last protocol beat to first line beat by phase, phase:cycles%s", c.name,
                 line);
        expect_true(missing == 0, $sformatf(
                    "%s: %0d of %0d phases not measured", c.name, missing, FLIT_BEATS));
        measure($sformatf("%s line latency at the best phase", c.name), best, 4, 0);
        measure($sformatf("%s line latency at the worst phase, behind a NOP", c.name), worst,
                4 + FLIT_BEATS - 1, 0);
        measure($sformatf("%s last line beat to first delivered transfer, max", c.name),
                c.rx_latency.maximum, 6, 0);
        expect_true(c.rx_latency.total >= ROUNDS * FLIT_BEATS, $sformatf(
                    "%s: only %0d delivery latency samples", c.name, c.rx_latency.total));
      end
    endtask
  endclass

  // Round trip 400 without errors: every slot carries payload
  class test_rtt400 extends acf_link_measure;
    function new(acf_link_env env);
      super.new(env, "rtt400");
    endfunction

    virtual task run();
      env.set_round_trip(400);
      bring_up();
      traffic_both(TRAFFIC_SATURATED, 4000);
      env.wait_cycles(1000);
      window_both(env.cycle, 64'h7FFF_FFFF_FFFF);
      env.wait_cycles(28_000);
      close_window();
      for (int e = 0; e < 2; e++) begin
        acf_link_end_check c;
        c = env.check[e];
        c.round_trip.print();
        measure($sformatf("%s share of slots with new payload", c.name),
                real'(c.meas_new) / c.meas_slots, 1.0, 1);
        measure($sformatf("%s delivered beats per cycle", c.name), delivered_rate(e), 0.995, 1);
        $display("%s: peak held %0d, peak window %0d", c.name, c.tx_peak, c.window_peak());
      end
      finish();
    endtask
  endclass

  // Saturated, round trip 400, independent bad flits each way
  class test_goodput extends acf_link_measure;
    int  ppm;
    real target;

    function new(acf_link_env env, string name, int ppm, real target);
      super.new(env, name);
      this.ppm = ppm;
      this.target = target;
    endfunction

    virtual function longint cycle_budget();
      return 400_000;
    endfunction

    task phase(int cycles, output real rate[2]);
      peaks_clear();
      window_both(env.cycle, 64'h7FFF_FFFF_FFFF);
      env.wait_cycles(cycles);
      close_window();
      for (int e = 0; e < 2; e++) rate[1-e] = delivered_rate(1 - e);
    endtask

    virtual task run();
      real clean[2], errors[2], gbn[2];
      int held[2], window[2];
      int length;
      length = (ppm >= 10_000) ? 32_000 : 48_000;
      env.set_round_trip(400);
      bring_up();
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(1000);
      phase(16_000, clean);

      env.channel[END_A].set_error_rate(ppm);
      env.channel[END_B].set_error_rate(ppm);
      phase(length, errors);
      for (int e = 0; e < 2; e++) begin
        held[e]   = env.check[e].tx_peak;
        window[e] = env.check[e].window_peak();
      end

      env.set_both(REG_CTRL, 0);
      env.wait_cycles(2000);
      phase(length, gbn);
      env.channel[END_A].clear_faults();
      env.channel[END_B].clear_faults();
      env.set_both(REG_CTRL, 1);

      for (int e = 0; e < 2; e++) begin
        string dir;
        dir = (e == END_A) ? "B to A" : "A to B";
        $display(
            "%s %s: delivered beats per cycle %0.4f clean, %0.4f with errors, %0.4f go-back-N only",
            name, dir, clean[e], errors[e], gbn[e]);
        $display("%s %s: peak window %0d of %0d at %s, peak held %0d of %0d at %s", name, dir,
                 window[e], RX_FLITS, env.check[e].name, held[1-e], TX_FLITS, env.check[1-e].name);
        measure($sformatf("%s delivered share with errors at %0d ppm", dir, ppm),
                errors[e] / clean[e], target, 1);
        $display("%s %s: go-back-N only share %0.4f (no target)", name, dir, gbn[e] / clean[e]);
      end
      print_figures();
      finish();
    endtask
  endclass

  // Delivery resumes after a burst within two round trips and REQ_TIMEOUT
  class test_burst_resume extends acf_link_measure;
    function new(acf_link_env env);
      super.new(env, "burst_resume");
    endfunction

    task burst(int e, int length);
      longint last_error, arrive, resume, bound;
      int last_seq;
      acf_link_channel ch;
      ch = env.channel[e];
      ch.burst_left = length;
      env.wait_cycles(length * FLIT_BEATS + 40);
      ch.clear_faults();
      last_error = ch.last_fault_cycle;
      env.wait_cycles(3 * 400 + 512 + 400);

      // Last flit the sender had sent when the burst ended
      last_seq = -1;
      for (int x = 0; x < SEQ_NUMS; x++) begin
        longint sent;
        sent = env.check[e].first_sent_at[x];
        if (sent >= 0 && sent <= last_error &&
            (last_seq < 0 || sent > env.check[e].first_sent_at[last_seq]))
          last_seq = x;
      end
      arrive = last_error + ch.delay;
      resume = env.check[1-e].delivered_at[last_seq];
      bound  = 2 * 400 + 512;
      $display("%s: %s burst of %0d ends at %0d, flit %0d delivered at %0d", name, ch.name, length,
               arrive, last_seq, resume);
      expect_true(last_seq >= 0 && resume >= 0, "burst flits never delivered");
      measure($sformatf("%s cycles from the last error to delivery", ch.name),
              real'(resume - arrive), real'(bound), 0);
    endtask

    virtual task run();
      env.set_round_trip(400);
      bring_up();
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(1500);
      burst(END_A, 20);
      burst(END_B, 50);
      burst(END_A, 3);
      burst(END_B, 8);
      finish();
      env.check[END_A].round_trip.print();
    endtask
  endclass

  function automatic acf_link_test create_review_test(string name, acf_link_env env);
    test_review_l1 l1;
    test_review_l2 l2;
    test_review_l3 l3;
    test_review_l4 l4;
    test_back_to_back b2b;
    test_latency latency;
    test_rtt400 rtt;
    test_goodput goodput;
    test_burst_resume burst;
    case (name)
      "review_l1": begin
        l1 = new(env, name, 2);
        return l1;
      end
      "review_l1_first": begin
        l1 = new(env, name, 1);
        return l1;
      end
      "review_l2": begin
        l2 = new(env);
        return l2;
      end
      "review_l3": begin
        l3 = new(env);
        return l3;
      end
      "review_l4": begin
        l4 = new(env);
        return l4;
      end
      "back_to_back": begin
        b2b = new(env);
        return b2b;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "rtt400": begin
        rtt = new(env);
        return rtt;
      end
      "goodput_1e3": begin
        goodput = new(env, name, 1000, 0.99);
        return goodput;
      end
      "goodput_1e2": begin
        goodput = new(env, name, 10_000, 0.90);
        return goodput;
      end
      "burst_resume": begin
        burst = new(env);
        return burst;
      end
      default: return null;
    endcase
  endfunction

endpackage
