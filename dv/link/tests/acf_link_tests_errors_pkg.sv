// Link tests: one per row of the error table, and the directed limits

package acf_link_tests_errors_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;

  // Shared steps: a rule hook on each channel and exact counter reads
  class acf_link_directed extends acf_link_test;
    acf_link_rule_hook hook[2];

    function new(acf_link_env env, string name);
      super.new(env, name);
      for (int e = 0; e < 2; e++) begin
        hook[e] = new();
        env.channel[e].hook = hook[e];
      end
    endfunction

    // Reads a counter once traffic is over and compares with a bound the
    // test states on top of the model's own check
    task expect_count(int e, int id, longint lo, longint hi = -1);
      longint value;
      env.read_counter(e, id, value);
      checks++;
      if (value < lo || (hi >= 0 && value > hi))
        acf_link_log::error($sformatf(
                            "%s: %s %s is %0d, test expects %0d to %0d (model %0d)",
                            name,
                            end_name(
                                e
                            ),
                            COUNTER_NAMES[id],
                            value,
                            lo,
                            hi,
                            env.check[e].counters.total(
                                id
                            )
                            ));
      else $display("%s: %s %s = %0d", name, end_name(e), COUNTER_NAMES[id], value);
    endtask

    task send_from(int e, int flits, int mode = TRAFFIC_SATURATED);
      env.traffic[e].start(mode, flits);
    endtask

    // Latest view of the checker, PROCESS_LAG cycles behind the ports
    function int sent_next(int e);
      return env.check[e].next;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Bad flits: CRC, poison and cut, each on a payload flit and a NOP
  //--------------------------------------------------------------------
  class test_err_bad extends acf_link_directed;
    int action;

    function new(acf_link_env env, string name, int action);
      super.new(env, name);
      this.action = action;
    endfunction

    virtual task run();
      env.set_round_trip(120);
      void'(hook[END_A].add(make_rule(action, TYPE_PAYLOAD, 20, 20, 1)));
      void'(hook[END_A].add(make_rule(action, TYPE_PAYLOAD, 45, 47, 1)));
      void'(hook[END_B].add(make_rule(action, TYPE_NOP, -1, -1, -1, 3)));
      bring_up();
      send_from(END_A, 200);
      finish();
      expect_count(END_B, RX_BAD, 4, 4);
      expect_count(END_A, RX_BAD, 3, 3);
      expect_count(END_B, REQ_SEL, 1);
      expect_count(END_A, TX_REPLAYS, 4);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Stray beats between flits, and before the first SOF after reset
  //--------------------------------------------------------------------
  class test_err_stray extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "err_stray");
    endfunction

    virtual task run();
      env.set_round_trip(100);
      env.channel[END_A].stray(3);
      bring_up();
      send_from(END_A, 300);
      send_from(END_B, 300);
      repeat (5) begin
        env.wait_cycles(200);
        env.channel[END_A].stray(2);
        env.channel[END_B].stray(1);
      end
      finish();
      expect_count(END_B, STRAY_BEATS, 10, 10);
      expect_count(END_A, STRAY_BEATS, 5, 5);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Good flits before the first good INIT, and INITs after link start
  //--------------------------------------------------------------------
  class test_err_ignored extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "err_ignored");
    endfunction

    function flit_t forged(int kind, int seq);
      link_header_t h;
      h = '{default: 0};
      h.kind = kind;
      h.seq = seq;
      h.ack = SEQ_MASK;
      return make_flit(h, {FLIT_W / 32{32'hA5C3_0F96}});
    endfunction

    virtual task run();
      longint value;
      env.set_round_trip(100);
      // Flits with good CRCs wait in the line ahead of the first INIT
      env.channel[END_A].inject(forged(TYPE_PAYLOAD, 0));
      env.channel[END_A].inject(forged(TYPE_NOP, 1));
      env.channel[END_A].inject(forged(TYPE_PAYLOAD, 1));
      bring_up();
      send_from(END_A, 50);
      send_from(END_B, 50);
      env.wait_cycles(300);
      env.channel[END_A].inject(make_flit('{kind: TYPE_INIT, ack: SEQ_MASK, default: 0}, '0));
      env.channel[END_A].inject(
          make_flit('{kind: TYPE_INIT, init_seen: 1, ack: SEQ_MASK, default: 0}, '0));
      finish();
      // After link start the peer's own INITs still in flight add to these
      env.read_counter(END_B, RX_IGNORED, value);
      expect_true(value >= 5, $sformatf("B RX_IGNORED %0d, expected at least 5", value));
      expect_count(END_B, RX_DUPS, 0, 0);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Duplicates: a copy right behind the flit, and a copy long after it
  //--------------------------------------------------------------------
  class acf_link_copy_hook extends acf_link_rule_hook;
    acf_link_channel channel;
    flit_t saved;
    bit have;
    int seq_now;
    int seq_later;
    int later_after;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (hdr.kind == TYPE_PAYLOAD && copy == 0 && hdr.seq == seq_now) channel.inject(f, 0);
      if (hdr.kind == TYPE_PAYLOAD && copy == 0 && hdr.seq == seq_later) begin
        saved = f;
        have  = 1;
      end
      if (have && hdr.kind == TYPE_PAYLOAD && hdr.seq == later_after) begin
        channel.inject(saved, 0);
        have = 0;
      end
      return super.fate(cycle, f, hdr, copy, gap);
    endfunction
  endclass

  class test_err_dup extends acf_link_directed;
    acf_link_copy_hook copier;

    function new(acf_link_env env);
      super.new(env, "err_dup");
      copier = new();
      copier.channel = env.channel[END_A];
      copier.seq_now = 30;
      copier.seq_later = 40;
      copier.later_after = 90;
      copier.have = 0;
      env.channel[END_A].hook = copier;
    endfunction

    virtual task run();
      env.set_round_trip(100);
      bring_up();
      send_from(END_A, 150);
      finish();
      expect_count(END_B, RX_DUPS, 2, 2);
      expect_count(END_B, RX_DISCARDS, 0, 0);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Window overflow: a hole held for long, flits past the window, one
  // go-back-N per re-request timeout
  //--------------------------------------------------------------------
  class test_err_past_window extends acf_link_directed;
    function new(acf_link_env env, string name = "err_past_window");
      super.new(env, name);
    endfunction

    virtual task run();
      int timeouts;
      longint start_cycle, end_cycle;
      env.set_round_trip(200);
      void'(hook[END_A].add(make_rule(FAULT_FLIP, TYPE_PAYLOAD, 100, 100, 32'h0000_003F)));
      bring_up();
      start_cycle = env.cycle;
      send_from(END_A, 600);
      finish();
      end_cycle = env.cycle;
      expect_count(END_B, RX_DISCARDS, 1);
      expect_count(END_B, REQ_GBN, 1);
      timeouts = int'((end_cycle - start_cycle) / 512) + 2;
      expect_true(env.check[END_B].gbn_requests <= timeouts, $sformatf(
                  "%0d go-back-N requests in %0d cycles",
                  env.check[END_B].gbn_requests,
                  end_cycle - start_cycle
                  ));
      // Without the once-per-timeout rule every flit past the window
      // would restart the replay
      expect_true(env.check[END_A].sent_replays <= timeouts * (TX_FLITS + 8), $sformatf(
                  "%0d replays for one hole", env.check[END_A].sent_replays));
      $display("%s: %0d go-back-N requests, %0d replays, peak window %0d", name,
               env.check[END_B].gbn_requests, env.check[END_A].sent_replays,
               env.check[END_B].window_peak());
      expect_true(env.check[END_B].window_peak() == RX_FLITS, "receive window never filled");
    endtask
  endclass

  //--------------------------------------------------------------------
  // Requests for flits not held, and a full selective queue
  //--------------------------------------------------------------------
  class test_err_req_drop extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "err_req_drop");
    endfunction

    virtual task run();
      acf_link_rule rule;
      env.set_round_trip(100);
      bring_up();
      send_from(END_A, 100);
      env.wait_cycles(1500);
      // Already released
      rule = hook[END_B].add(make_rule(FAULT_FORGE, TYPE_NOP, -1, -1, -1, 1));
      rule.set_req_kind = REQ_SELECTIVE;
      rule.set_req_seq = 3;
      env.wait_cycles(200);
      // Not yet sent
      rule = hook[END_B].add(make_rule(FAULT_FORGE, TYPE_NOP, -1, -1, -1, 1));
      rule.set_req_kind = REQ_GO_BACK;
      rule.set_req_seq = 500;
      env.wait_cycles(200);
      finish();
      expect_count(END_A, REQ_DROPS, 2, 2);
      expect_count(END_A, TX_REPLAYS, 0, 0);
    endtask
  endclass

  class acf_link_queue_hook extends acf_link_rule_hook;
    acf_link_env env;
    int left;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (left > 0 && hdr.kind != TYPE_INIT) begin
        left--;
        hdr.req_valid = 1;
        hdr.req_kind  = REQ_SELECTIVE;
        hdr.req_seq   = seq_sub(env.check[END_A].next, 1 + left);
        f[HDR_W-1:0]  = encode_header(hdr);
        return FAULT_FORGE;
      end
      return FAULT_NONE;
    endfunction
  endclass

  class test_err_queue_full extends acf_link_directed;
    acf_link_queue_hook forger;

    function new(acf_link_env env);
      super.new(env, "err_queue_full");
      forger = new();
      forger.env = env;
      forger.left = 0;
      env.channel[END_B].hook = forger;
    endfunction

    // The requests are for the last flits A sent before its line stops.
    // With a round trip of 600 their acks come after the last request,
    // so every queued entry is still held when the queue fills.
    virtual task run();
      longint value;
      env.set_round_trip(600);
      env.set_both(REG_REPLAY_TIMEOUT, 4000);
      bring_up();
      send_from(END_A, 400);
      env.wait_cycles(800);
      env.channel[END_A].ready_mode = READY_NEVER;
      forger.left = REQ_DEPTH + 4;
      env.wait_cycles(FLIT_BEATS * (REQ_DEPTH + 8) + env.channel[END_B].delay + 40);
      env.channel[END_A].ready_mode = READY_ALWAYS;
      finish();
      env.read_counter(END_A, REQ_DROPS, value);
      expect_true(
          value >= 4, $sformatf(
          "A REQ_DROPS %0d with %0d requests into a queue of %0d", value, REQ_DEPTH + 4, REQ_DEPTH
          ));
    endtask
  endclass

  //--------------------------------------------------------------------
  // Ack outside the sent window
  //--------------------------------------------------------------------
  class test_err_ack extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "err_ack");
    endfunction

    virtual task run();
      acf_link_rule rule;
      env.set_round_trip(100);
      bring_up();
      send_from(END_A, 60);
      env.wait_cycles(1200);
      rule = hook[END_B].add(make_rule(FAULT_FORGE, TYPE_NOP, -1, -1, -1, 1));
      rule.set_ack = 700;
      env.wait_cycles(200);
      send_from(END_A, 60);
      finish();
      expect_count(END_A, ACK_ERRS, 1, 1);
      expect_count(END_B, ACK_ERRS, 0, 0);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Replay buffer full: acks take longer than TX_FLITS slots
  //--------------------------------------------------------------------
  class test_full_replay extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "full_replay");
    endfunction

    virtual task run();
      longint taken;
      env.channel[END_A].delay = 40;
      env.channel[END_B].delay = TX_FLITS * FLIT_BEATS * 2;
      env.set_both(REG_REPLAY_TIMEOUT, 16'hFFFF);
      bring_up();
      send_from(END_A, 3 * TX_FLITS);
      env.wait_cycles(TX_FLITS * FLIT_BEATS + 300);
      taken = env.traffic[END_A].beats_taken;
      env.wait_cycles(400);
      expect_true(env.traffic[END_A].beats_taken == taken,
                  "protocol beats taken with the replay buffer full");
      $display("%s: %0d flits taken before the buffer filled, peak held %0d", name,
               taken / FLIT_BEATS, env.check[END_A].tx_peak);
      expect_true(env.check[END_A].tx_peak == TX_FLITS, "replay buffer never full");
      finish();
      expect_count(END_A, EXPIRIES, 0, 0);
    endtask

    virtual function longint cycle_budget();
      return 600_000;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Replay timer: expiries while acks are lost, one during a replay, and
  // retrain after REPLAY_LIMIT
  //--------------------------------------------------------------------
  class test_expiry extends acf_link_directed;
    bit during_replay;

    function new(acf_link_env env, string name, bit during_replay);
      super.new(env, name);
      this.during_replay = during_replay;
    endfunction

    // With a round trip of 400 the replay that the first expiry starts
    // covers about 60 held flits, so the second expiry lands inside it
    virtual task run();
      env.set_round_trip(during_replay ? 400 : 100);
      env.set_both(REG_REPLAY_TIMEOUT, during_replay ? 450 : 300);
      env.set_both(REG_REPLAY_LIMIT, 100);
      bring_up();
      send_from(END_A, 600);
      env.wait_cycles(800);
      env.channel[END_B].all_bad = 1;
      env.wait_cycles(during_replay ? 1400 : 900);
      env.channel[END_B].clear_faults();
      finish();
      expect_count(END_A, EXPIRIES, 2);
      expect_count(END_A, TX_REPLAYS, 2);
    endtask
  endclass

  class test_retrain extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "retrain");
    endfunction

    virtual task run();
      bit [31:0] status;
      env.set_round_trip(100);
      env.set_both(REG_REPLAY_TIMEOUT, 200);
      env.set_both(REG_REPLAY_LIMIT, 3);
      bring_up();
      send_from(END_A, 200);
      env.wait_cycles(500);
      env.channel[END_B].all_bad = 1;
      env.wait_cycles(200 * 3 + 300);
      expect_true(env.vif[END_A].retrain_req === 1'b1, "retrain_req not raised");
      env.read_reg(END_A, REG_STATUS, status);
      expect_true(status[0], "STATUS.RETRAIN not set");
      env.write_reg(END_A, REG_STATUS, 32'h1);
      env.read_reg(END_A, REG_STATUS, status);
      env.channel[END_B].clear_faults();
      finish();
      expect_true(env.vif[END_B].retrain_req === 1'b0, "retrain_req raised on B");
      expect_count(END_A, EXPIRIES, 3);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Replay timer stopped while nothing is outstanding: single flits sent
  // some time after the last ack, each acked well within REPLAY_TIMEOUT
  // of its own send but not of the ack before it
  //--------------------------------------------------------------------
  class test_timer_idle extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "timer_idle");
    endfunction

    virtual task run();
      env.set_round_trip(150);
      env.set_both(REG_REPLAY_TIMEOUT, 200);
      env.traffic[END_A].on_max  = 1;
      env.traffic[END_A].off_min = 200;
      env.traffic[END_A].off_max = 220;
      bring_up();
      send_from(END_A, 40, TRAFFIC_BURSTY);
      finish();
      env.check[END_A].round_trip.print();
      expect_count(END_A, EXPIRIES, 0, 0);
      expect_count(END_A, TX_REPLAYS, 0, 0);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Replay timer after an expiry whose replay is cut short by the acks.
  // The acks of the first copies are lost, so the timer expires and starts
  // replaying the held flits. Acks get through again from the start of the
  // replay and release everything while it runs (with 30 flits held) or
  // near its end (with 10). A new flit then follows after an idle gap; it
  // is acked within REPLAY_TIMEOUT of its send but not of the last ack
  // move, so a timer left running expires early.
  //--------------------------------------------------------------------
  class test_timer_after_replay extends acf_link_directed;
    int held;

    function new(acf_link_env env, string name, int held);
      super.new(env, name);
      this.held = held;
    endfunction

    task wait_replay_of(int seq);
      int copies;
      copies = 0;
      while (copies < 2) begin
        @(posedge env.vif[END_A].clk);
        if (env.vif[END_A].line_tx_valid && env.vif[END_A].line_tx_sof &&
            env.vif[END_A].line_tx_ready) begin
          link_header_t hdr;
          hdr = decode_header(env.vif[END_A].line_tx_data[HDR_W-1:0]);
          if (hdr.kind == TYPE_PAYLOAD && hdr.seq == seq) copies++;
        end
      end
    endtask

    virtual task run();
      int timeout, round_trip;
      timeout = 300;
      round_trip = 156;
      env.set_round_trip(round_trip);
      env.set_both(REG_REPLAY_TIMEOUT, timeout);
      bring_up();
      env.channel[END_B].all_bad = 1;
      send_from(END_A, held);
      wait_replay_of(0);
      env.channel[END_B].all_bad = 0;
      env.wait_cycles(held * FLIT_BEATS + timeout - round_trip + 40);
      send_from(END_A, 1);
      finish();
      expect_count(END_A, EXPIRIES, 1, 1);
      expect_count(END_A, TX_REPLAYS, 1, held);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Sequence numbers wrap several times, with errors both ways
  //--------------------------------------------------------------------
  class test_wrap extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "wrap");
    endfunction

    virtual function longint cycle_budget();
      return 3 * SEQ_NUMS * FLIT_BEATS * 4 + 200_000;
    endfunction

    virtual task run();
      env.set_round_trip(160);
      env.channel[END_A].set_error_rate(5_000);
      env.channel[END_B].set_error_rate(5_000);
      bring_up();
      send_from(END_A, 3 * SEQ_NUMS + 17);
      send_from(END_B, 3 * SEQ_NUMS + 5, TRAFFIC_BURSTY);
      while (!(env.traffic[END_A].idle() && env.traffic[END_B].idle())) env.wait_cycles(500);
      env.channel[END_A].clear_faults();
      env.channel[END_B].clear_faults();
      finish();
      print_figures();
      expect_true(env.stream[END_A].delivered == 3 * SEQ_NUMS + 17, "A to B short");
      expect_true(env.stream[END_B].delivered == 3 * SEQ_NUMS + 5, "B to A short");
    endtask
  endclass

  //--------------------------------------------------------------------
  // Selective replay switched off and on during traffic with errors
  //--------------------------------------------------------------------
  class test_sel_toggle extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "sel_toggle");
    endfunction

    virtual function longint cycle_budget();
      return 600_000;
    endfunction

    virtual task run();
      env.set_round_trip(200);
      env.channel[END_A].set_error_rate(10_000);
      env.channel[END_B].set_error_rate(10_000);
      bring_up();
      send_from(END_A, -1);
      send_from(END_B, -1, TRAFFIC_BURSTY);
      for (int i = 0; i < 6; i++) begin
        env.wait_cycles(env.rng.range(1500, 3000));
        fork
          env.write_reg(END_A, REG_CTRL, {31'b0, i[0]});
          if (i % 3 != 2) env.write_reg(END_B, REG_CTRL, {31'b0, i[0]});
        join
      end
      env.set_both(REG_CTRL, 1);
      env.channel[END_A].clear_faults();
      env.channel[END_B].clear_faults();
      finish();
      print_figures();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Link start: reset with a full line both ways, with INITs lost
  //--------------------------------------------------------------------
  class test_init extends acf_link_directed;
    int lose;

    function new(acf_link_env env, string name, int lose);
      super.new(env, name);
      this.lose = lose;
    endfunction

    virtual task run();
      longint value;
      longint prior [2];
      env.set_round_trip(400);
      bring_up();
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(3000);
      env.traffic[END_A].stop();
      env.traffic[END_B].stop();
      case (lose)
        1: void'(hook[END_A].add(make_rule(FAULT_FLIP, TYPE_INIT, -1, -1, -1, 3)));
        2: begin
          acf_link_rule rule;
          rule = hook[END_A].add(make_rule(FAULT_POISON, TYPE_INIT, -1, -1, -1, 2));
          rule.seen = 1;
        end
        3: void'(hook[END_B].add(make_rule(FAULT_CUT, TYPE_INIT, -1, -1, -1, 3)));
        4: begin
          acf_link_rule rule;
          rule = hook[END_B].add(make_rule(FAULT_FLIP, TYPE_INIT, -1, -1, -1, 2));
          rule.seen = 1;
        end
        5: begin
          void'(hook[END_A].add(make_rule(FAULT_FLIP, TYPE_INIT, -1, -1, -1, 20)));
          void'(hook[END_B].add(make_rule(FAULT_POISON, TYPE_INIT, -1, -1, -1, 20)));
        end
        default: ;
      endcase
      env.reset_ends(1, 1, 5);
      env.wait_cycles(PROCESS_LAG + 2);
      prior[END_A] = env.stream[END_A].delivered;
      prior[END_B] = env.stream[END_B].delivered;
      bring_up();
      traffic_both(TRAFFIC_SATURATED, 300);
      finish();
      env.read_counter(END_B, RX_IGNORED, value);
      expect_true(value > 0, "no old flit ignored at B after the reset");
      env.read_counter(END_A, RX_IGNORED, value);
      expect_true(value > 0, "no old flit ignored at A after the reset");
      expect_true(
          env.stream[END_A].delivered - prior[END_A] == 300 &&
                  env.stream[END_B].delivered - prior[END_B] == 300,
          "not every flit after the reset delivered");
    endtask
  endclass

  //--------------------------------------------------------------------
  // One end reset alone: the other end gets no acks and retrains
  //--------------------------------------------------------------------
  class test_reset_one extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "reset_one");
    endfunction

    virtual task run();
      env.set_round_trip(100);
      env.set_both(REG_REPLAY_TIMEOUT, 200);
      env.set_both(REG_REPLAY_LIMIT, 4);
      bring_up();
      traffic_both(TRAFFIC_BURSTY);
      env.wait_cycles(2000);
      env.reset_ends(0, 1, 4);
      env.wait_cycles(200 * 6 + 400);
      expect_true(env.vif[END_A].retrain_req === 1'b1, "A did not raise retrain_req");
      expect_true(env.vif[END_B].link_up === 1'b0, "B came up against a running peer");
      env.traffic[END_A].stop();
      env.traffic[END_B].stop();
      env.reset_ends(1, 1, 4);
      bring_up();
      traffic_both(TRAFFIC_SATURATED, 200);
      finish();
    endtask
  endclass

  function automatic acf_link_test create_errors_test(string name, acf_link_env env);
    test_err_bad bad;
    test_err_stray stray;
    test_err_ignored ignored;
    test_err_dup dup;
    test_err_past_window past;
    test_err_req_drop drop;
    test_err_queue_full queue;
    test_err_ack ack;
    test_full_replay full;
    test_expiry expiry;
    test_retrain retrain;
    test_wrap wrap;
    test_timer_idle timer_idle;
    test_timer_after_replay after_replay;
    test_sel_toggle toggle;
    test_init init;
    test_reset_one one;
    case (name)
      "err_crc": begin
        bad = new(env, name, FAULT_FLIP);
        return bad;
      end
      "err_poison": begin
        bad = new(env, name, FAULT_POISON);
        return bad;
      end
      "err_cut": begin
        bad = new(env, name, FAULT_CUT);
        return bad;
      end
      "err_stray": begin
        stray = new(env);
        return stray;
      end
      "err_ignored": begin
        ignored = new(env);
        return ignored;
      end
      "err_dup": begin
        dup = new(env);
        return dup;
      end
      "err_past_window": begin
        past = new(env);
        return past;
      end
      "err_req_drop": begin
        drop = new(env);
        return drop;
      end
      "err_queue_full": begin
        queue = new(env);
        return queue;
      end
      "err_ack": begin
        ack = new(env);
        return ack;
      end
      "full_replay": begin
        full = new(env);
        return full;
      end
      "err_expiry": begin
        expiry = new(env, name, 0);
        return expiry;
      end
      "expiry_in_replay": begin
        expiry = new(env, name, 1);
        return expiry;
      end
      "retrain": begin
        retrain = new(env);
        return retrain;
      end
      "timer_after_replay": begin
        after_replay = new(env, name, 10);
        return after_replay;
      end
      "timer_replay_cut": begin
        after_replay = new(env, name, 30);
        return after_replay;
      end
      "timer_idle": begin
        timer_idle = new(env);
        return timer_idle;
      end
      "wrap": begin
        wrap = new(env);
        return wrap;
      end
      "sel_toggle": begin
        toggle = new(env);
        return toggle;
      end
      "init_full_line": begin
        init = new(env, name, 0);
        return init;
      end
      "init_lost_a": begin
        init = new(env, name, 1);
        return init;
      end
      "init_seen_lost_a": begin
        init = new(env, name, 2);
        return init;
      end
      "init_lost_b": begin
        init = new(env, name, 3);
        return init;
      end
      "init_seen_lost_b": begin
        init = new(env, name, 4);
        return init;
      end
      "init_lost_both": begin
        init = new(env, name, 5);
        return init;
      end
      "reset_one": begin
        one = new(env);
        return one;
      end
      default: return null;
    endcase
  endfunction

endpackage
