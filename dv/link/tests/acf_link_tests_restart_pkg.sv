// Link tests: a reset of one end alone, and skewed resets of both

package acf_link_tests_restart_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;
  import acf_link_tests_house_pkg::*;

  localparam int BEFORE_TRAFFIC = 0;
  localparam int BEFORE_IDLE = 1;
  localparam int BEFORE_FULL = 2;

  class acf_link_restart_test extends acf_link_house_test;
    longint offered_before  [2];
    longint delivered_before[2];

    function new(acf_link_env env, string name);
      super.new(env, name);
    endfunction

    virtual function longint cycle_budget();
      return 400_000;
    endfunction

    function void note_streams();
      for (int e = 0; e < 2; e++) begin
        offered_before[e]   = env.stream[e].offered;
        delivered_before[e] = env.stream[e].delivered;
      end
    endfunction

    // The integrator resets both ends: both come up with no cause left,
    // and every flit offered after that arrives once and in order
    task both_restart(int flits);
      for (int e = 0; e < 2; e++) env.traffic[e].stop();
      restart(1, 1, env.rng.range(1, 8));
      bring_up();
      env.wait_cycles(PROCESS_LAG + 8);
      note_streams();
      for (int e = 0; e < 2; e++) begin
        read_status_port(e, STATUS_LINK_UP, "after both ends were reset");
        read_zero(e, PEER_RESTARTS, "after both ends were reset");
        read_zero(e, NO_INIT, "after both ends were reset");
      end
      traffic_both(TRAFFIC_BURSTY, flits);
      finish();
      for (int e = 0; e < 2; e++) begin
        longint offered, delivered;
        offered   = env.stream[e].offered - offered_before[e];
        delivered = env.stream[e].delivered - delivered_before[e];
        expect_true(offered == flits && delivered == flits, $sformatf(
                    "%s: %0d flits offered and %0d delivered after the reset of both, expected %0d",
                    env.stream[e].name,
                    offered,
                    delivered,
                    flits
                    ));
        expect_true(env.vif[e].retrain_req === 1'b0, $sformatf(
                    "%s: retrain_req high after traffic resumed", end_name(e)));
      end
    endtask
  endclass

  //--------------------------------------------------------------------
  // End x reset alone in mid-traffic, with nothing outstanding at either
  // end, or while the peer's replay buffer is full. Both lines are ready
  // and clean from x's reset on.
  //--------------------------------------------------------------------
  class test_restart_alone extends acf_link_restart_test;
    int x;
    int situation;

    function new(acf_link_env env, string name, int x, int situation);
      super.new(env, name);
      this.x = x;
      this.situation = situation;
    endfunction

    // Nothing held and unacknowledged at either end, from the checker's
    // view PROCESS_LAG cycles back. Acks only move on, so that holds now.
    function bit nothing_outstanding();
      for (int e = 0; e < 2; e++) begin
        acf_link_end_check c;
        c = env.check[e];
        if (c.base != c.next || c.next != c.wr_seq) return 0;
      end
      return 1;
    endfunction

    virtual task run();
      int y, waited;
      longint delivered_at_peer;
      y = 1 - x;
      env.set_round_trip(200);
      bring_up();

      case (situation)
        BEFORE_TRAFFIC: begin
          traffic_both(TRAFFIC_SATURATED);
          env.wait_cycles(2000 + env.rng.range(0, FLIT_BEATS - 1));
        end
        BEFORE_IDLE: begin
          traffic_both(TRAFFIC_BURSTY, 100);
          env.wait_quiet();
          env.wait_cycles(2 * PROCESS_LAG + 400);
          expect_true(nothing_outstanding(), "flits still outstanding before the reset");
        end
        default: begin
          // The peer gets no acks, so its buffer fills
          env.channel[x].all_bad = 1;
          env.traffic[y].start(TRAFFIC_SATURATED);
          waited = 0;
          while (waited < 40_000 && !(env.vif[y].tx_in_ready === 1'b0 && seq_sub(
              env.check[y].wr_seq, env.check[y].base
          ) == TX_FLITS)) begin
            env.wait_cycles(1);
            waited++;
          end
          env.wait_cycles(4 * FLIT_BEATS);
          expect_true(env.vif[y].tx_in_ready === 1'b0 && seq_sub(
                      env.check[y].wr_seq, env.check[y].base) == TX_FLITS, $sformatf(
                      "%s's replay buffer not full before the reset", end_name(y)));
          env.channel[x].clear_faults();
        end
      endcase

      // The checker runs PROCESS_LAG cycles behind, so the count at the
      // reset is taken that much later
      env.reset_ends(x == END_A, x == END_B, env.rng.range(1, 8));
      fork
        begin
          env.wait_cycles(PROCESS_LAG);
          delivered_at_peer = env.stream[x].delivered;
        end
      join_none

      wait_retrain(y, env.channel[x].delay + 2 * FLIT_BEATS + 100);
      wait_retrain(x, env.check[x].init_holdoff + 2 * FLIT_BEATS + 200);
      check_detection(x, name);

      read_status_port(y, STATUS_LINK_UP | STATUS_PEER_RESTART, "at the end that stayed up");
      read_status_port(x, STATUS_NO_INIT, "at the end that was reset");
      read_nonzero(y, PEER_RESTARTS, "at the end that stayed up");
      read_zero(y, NO_INIT, "at the end that stayed up");
      read_nonzero(x, NO_INIT, "at the end that was reset");
      read_zero(x, PEER_RESTARTS, "at the end that was reset");
      read_zero(x, RX_DELIVERED, "at the end that was reset");
      expect_true(env.vif[y].link_up === 1'b1 && env.vif[x].link_up === 1'b0, $sformatf(
                  "link_up %b at %s, %b at %s after %s alone was reset",
                  env.vif[y].link_up,
                  end_name(
                      y
                  ),
                  env.vif[x].link_up,
                  end_name(
                      x
                  ),
                  end_name(
                      x
                  )
                  ));
      if (situation == BEFORE_FULL)
        expect_true(env.vif[y].tx_in_ready === 1'b0, $sformatf(
                    "%s's replay buffer no longer full after %s's reset", end_name(y), end_name(x)
                    ));

      // The stream checks delivery order; this only reports how many of
      // x's old flits the peer still took after the reset
      env.wait_cycles(PROCESS_LAG + 8);
      $display("%s: %s delivered %0d of %s's flits after %s's reset", name, end_name(y),
               env.stream[x].delivered - delivered_at_peer, end_name(x), end_name(x));

      both_restart((FLIT_BEATS > 2) ? 200 : 100);
      print_figures();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Resets of both ends in mid-traffic, the later one ending up to the
  // hold-off less the line delay after the earlier one. Neither end may
  // raise retrain_req from the end of the later reset.
  //--------------------------------------------------------------------
  class test_restart_skewed extends acf_link_restart_test;
    bit watching;
    int raised[2];
    longint raised_first[2];

    function new(acf_link_env env);
      super.new(env, "restart_skewed");
    endfunction

    task watch_retrain(int e);
      forever begin
        @(negedge env.vif[END_A].clk);
        if (watching && env.vif[e].retrain_req !== 1'b0) begin
          if (raised[e] == 0) raised_first[e] = env.cycle;
          raised[e]++;
        end
      end
    endtask

    // Each end's reset lasts `hold` cycles, the later one starting `skew`
    // cycles after the earlier one
    task reset_skewed(int first, int skew, int hold);
      int later;
      later = 1 - first;
      @(negedge env.vif[END_A].clk);
      env.vif[first].rst_n = 0;
      env.apb[first].release_bus();
      for (int t = 1; t <= skew + hold; t++) begin
        @(negedge env.vif[END_A].clk);
        if (t == hold) env.vif[first].rst_n = 1;
        if (t == skew) begin
          env.vif[later].rst_n = 0;
          env.apb[later].release_bus();
        end
      end
      env.vif[later].rst_n = 1;
      holdoff_after_reset(1, 1);
    endtask

    virtual task run();
      int d, margin, skews[3];
      longint delivered_from[2];
      env.set_round_trip(200);
      d = env.channel[END_A].delay + 1;
      margin = INIT_HOLDOFF_RESET - d;
      // Below the line delay, past the point where the later end sees an
      // INIT while still up, and near the margin
      skews[0] = env.rng.range(1, d / 2);
      skews[1] = d + 2 * FLIT_BEATS + 20 + env.rng.range(0, FLIT_BEATS - 1);
      skews[2] = margin - 2 * FLIT_BEATS - env.rng.range(0, FLIT_BEATS - 1);
      fork
        watch_retrain(END_A);
        watch_retrain(END_B);
      join_none
      bring_up();
      for (int e = 0; e < 2; e++) delivered_from[e] = env.stream[e].delivered;
      traffic_both(TRAFFIC_SATURATED);

      for (int round = 0; round < 6; round++) begin
        int first, skew, hold;
        bit early_peer_restart;
        first = round % 2;
        skew  = skews[round/2];
        hold  = env.rng.range(1, 8);
        env.wait_cycles(env.rng.range(800, 1500));

        fork
          reset_skewed(first, skew, hold);
          begin
            early_peer_restart = 0;
            while (env.vif[1-first].rst_n === 1'b1) begin
              if (env.vif[first].rst_n === 1'b1 && env.vif[1-first].retrain_req === 1'b1)
                early_peer_restart = 1;
              @(negedge env.vif[END_A].clk);
            end
          end
        join

        // Outputs are low in the first cycle after reset, so watching
        // starts right away
        raised   = '{0, 0};
        watching = 1;
        bring_up();
        for (int e = 0; e < 2; e++) read_status_port(e, STATUS_LINK_UP, "after skewed resets");
        fork
          begin
            read_zero(END_A, PEER_RESTARTS, "after skewed resets");
            read_zero(END_A, NO_INIT, "after skewed resets");
          end
          begin
            read_zero(END_B, PEER_RESTARTS, "after skewed resets");
            read_zero(END_B, NO_INIT, "after skewed resets");
          end
        join
        env.wait_cycles(1500);
        watching = 0;
        $display("%s: %s reset first, skew %0d of a margin of %0d (line delay %0d)", name,
                 end_name(first), skew, margin, d);
        $display("%s: %s retrain_req before its own reset %0b, cycles high after both A %0d B %0d",
                 name, end_name(1 - first), early_peer_restart, raised[END_A], raised[END_B]);
        for (int e = 0; e < 2; e++)
        expect_true(raised[e] == 0, $sformatf(
                    "round %0d: %s raised retrain_req at cycle %0d, after the later reset",
                    round,
                    end_name(
                        e
                    ),
                    raised_first[e]
                    ));
      end

      finish();
      for (int e = 0; e < 2; e++)
        expect_true(env.stream[e].delivered > delivered_from[e], $sformatf(
                    "%s: nothing delivered through the skewed resets", env.stream[e].name));
      both_restart((FLIT_BEATS > 2) ? 200 : 100);
      print_figures();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Reset of the end that came up first, during link start (the message
  // model's counterexample). A comes up while B, holding A's INIT, waits
  // for one with init_seen, and A is reset alone with its flit 0 in the
  // line to B. B comes up on that old flit, and A must drop B's last
  // INITs in its hold-off and raise NO_INIT on B's first NOP after it.
  //--------------------------------------------------------------------

  // Line from A to B. Before A's reset, A's INITs with init_seen are
  // poisoned, so B is not up when A is. After it, with `poison_after`
  // set, every INIT from A is poisoned, which is every flit A sends until
  // it is up. Should A come up, its new flits reach B clean.
  class acf_link_lone_start_a_hook extends acf_link_fault_hook;
    bit poison_after;
    bit after_reset;
    bit pass_all;
    longint flit0_at;
    longint first_traffic_at;
    link_header_t first_traffic;
    int poisoned_before;
    int poisoned_after;

    function new(bit poison_after);
      this.poison_after = poison_after;
      after_reset = 0;
      pass_all = 0;
      flit0_at = -1;
      first_traffic_at = -1;
      poisoned_before = 0;
      poisoned_after = 0;
    endfunction

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (pass_all) return FAULT_NONE;
      if (after_reset) begin
        if (!poison_after || hdr.kind != TYPE_INIT) return FAULT_NONE;
        poisoned_after++;
        return FAULT_POISON;
      end
      if (hdr.kind == TYPE_INIT && hdr.init_seen) begin
        poisoned_before++;
        return FAULT_POISON;
      end
      if (hdr.kind != TYPE_INIT && first_traffic_at < 0) begin
        first_traffic_at = cycle;
        first_traffic = hdr;
      end
      if (hdr.kind == TYPE_PAYLOAD && hdr.seq == 0 && copy == 0 && flit0_at < 0) flit0_at = cycle;
      return FAULT_NONE;
    endfunction
  endclass

  // Line from B to A, recorded from A's reset on
  typedef struct {
    longint cycle;
    link_header_t hdr;
  } sent_flit_t;

  class acf_link_lone_start_b_hook extends acf_link_fault_hook;
    bit recording;
    sent_flit_t sent[$];

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      sent_flit_t s;
      if (recording && sent.size() < 4096) begin
        s.cycle = cycle;
        s.hdr   = hdr;
        sent.push_back(s);
      end
      return FAULT_NONE;
    endfunction
  endclass

  class test_murphi_lone_start extends acf_link_restart_test;
    bit init_reaches_b;
    acf_link_lone_start_a_hook to_b;
    acf_link_lone_start_b_hook to_a;
    longint b_up_at;

    function new(acf_link_env env, string name, bit init_reaches_b);
      super.new(env, name);
      this.init_reaches_b = init_reaches_b;
      to_b = new(!init_reaches_b);
      to_a = new();
      to_a.recording = 0;
      env.channel[END_A].hook = to_b;
      env.channel[END_B].hook = to_a;
      b_up_at = -1;
    endfunction

    task watch_b_up();
      forever begin
        @(posedge env.vif[END_B].clk);
        if (b_up_at < 0 && env.vif[END_B].link_up === 1'b1) b_up_at = env.cycle;
      end
    endtask

    virtual task run();
      int d_ab, d_ba, holdoff, hold, waited, late_inits;
      longint reset_end, flit0_arrival, last_init_age, first_after, rise_a, rise_b;
      longint delivered_before;
      link_header_t first_after_hdr;

      env.set_round_trip(400);
      d_ab = env.channel[END_A].delay + 1;
      d_ba = env.channel[END_B].delay + 1;
      if (!$value$plusargs("INIT_HOLDOFF=%d", holdoff)) holdoff = INIT_HOLDOFF_RESET;
      $display("%s: line delay A to B %0d, B to A %0d, round trip about %0d, INIT_HOLDOFF %0d",
               name, d_ab, d_ba, d_ab + d_ba + 2 * FLIT_BEATS + 12, holdoff);
      expect_true(d_ab + d_ba + 4 * FLIT_BEATS + 40 < holdoff,
                  "the hold-off does not cover the round trip");

      // Link start with B held back
      send_from_a(1);
      waited = 0;
      while (waited < 20_000 && to_b.flit0_at < 0) begin
        env.wait_cycles(1);
        waited++;
      end
      expect_true(to_b.flit0_at >= 0, "A never sent flit 0");
      if (to_b.flit0_at < 0) return;

      // Reset A alone in the cycle after flit 0 left, before the next
      // flit's beat 0 can be taken
      hold = env.rng.range(1, 8);
      expect_true(env.vif[END_A].link_up === 1'b1 && env.vif[END_B].link_up !== 1'b1, $sformatf(
                  "link_up A %b B %b when A was reset, expected A up and B not",
                  env.vif[END_A].link_up,
                  env.vif[END_B].link_up
                  ));
      to_b.after_reset = 1;
      to_a.recording = 1;
      env.vif[END_A].rst_n = 0;
      env.apb[END_A].release_bus();
      fork
        watch_b_up();
      join_none
      repeat (hold) env.wait_cycles(1);
      env.vif[END_A].rst_n = 1;
      holdoff_after_reset(1, 0);

      // New flits at A, which must not reach B before both ends are reset
      env.wait_cycles(4);
      send_from_a(3);

      if (init_reaches_b) wait_retrain(END_B, d_ab + FLIT_BEATS + 100);
      wait_retrain(END_A, holdoff + FLIT_BEATS + 200);
      env.wait_cycles(PROCESS_LAG + 8);

      // Arrivals, in the checker's cycles
      reset_end = env.check[END_A].rx.reset_end;
      flit0_arrival = to_b.flit0_at + d_ab;
      late_inits = 0;
      last_init_age = -1;
      first_after = -1;
      foreach (to_a.sent[i]) begin
        longint age;
        age = to_a.sent[i].cycle + d_ba - reset_end;
        if (age < 0) continue;
        if (age < holdoff) begin
          if (to_a.sent[i].hdr.kind == TYPE_INIT && to_a.sent[i].hdr.init_seen) begin
            late_inits++;
            last_init_age = age;
          end
        end else if (first_after < 0) begin
          first_after = age;
          first_after_hdr = to_a.sent[i].hdr;
        end
      end
      rise_a = rise_after(END_A, reset_end);
      rise_b = rise_after(END_B, reset_end);
      $display("%s: A came up and sent flit 0 at %0d, A reset %0d cycles, rst_n high at %0d", name,
               to_b.flit0_at, hold, reset_end);
      $display("%s: flit 0 reached B at %0d, B link_up at %0d", name, flit0_arrival, b_up_at);
      $display("%s: %0d INITs with init_seen from B reached A after its reset, the last at %0d",
               name, late_inits, last_init_age);
      $display("%s: first flit from B after the hold-off at %0d (%s), A retrain_req at %0d", name,
               first_after, (first_after >= 0) ? header_str(first_after_hdr) : "none", rise_a);
      if (init_reaches_b)
        $display(
            "%s: B retrain_req %0d cycles after A's reset (bound %0d)",
            name,
            rise_b,
            d_ab + FLIT_BEATS + 14
        );
      else $display("%s: %0d INITs from A poisoned after its reset", name, to_b.poisoned_after);

      // The case the model found
      expect_true(to_b.poisoned_before > 0, "no INIT with init_seen from A was held back");
      expect_true(to_b.first_traffic_at == to_b.flit0_at && to_b.first_traffic.kind == TYPE_PAYLOAD,
                  "A's first flit after coming up was not payload flit 0");
      expect_true(late_inits > 0, "no INIT with init_seen from B reached A after its reset");
      expect_true(last_init_age < holdoff, "an INIT from B arrived after A's hold-off");
      expect_true(b_up_at >= flit0_arrival && b_up_at <= flit0_arrival + HEADER_AGE, $sformatf(
                  "B link_up at %0d, flit 0 reached it at %0d", b_up_at, flit0_arrival));

      // A: dropped B's INITs, NO_INIT on B's first NOP after the hold-off
      expect_true(first_after >= 0 && first_after_hdr.kind != TYPE_INIT,
                  "B's first flit after A's hold-off is not a payload flit or NOP");
      expect_true(rise_a >= holdoff && rise_a <= holdoff + FLIT_BEATS + 7, $sformatf(
                  "A retrain_req %0d cycles after its reset, expected %0d to %0d",
                  rise_a,
                  holdoff,
                  holdoff + FLIT_BEATS + 7
                  ));
      read_status_port(END_A, STATUS_NO_INIT, "at A after its reset");
      read_nonzero(END_A, NO_INIT, "at A after its reset");
      read_zero(END_A, PEER_RESTARTS, "at A after its reset");
      read_zero(END_A, RX_DELIVERED, "at A after its reset");
      expect_true(env.vif[END_A].link_up === 1'b0, "A came up after its reset");

      // B: up on the old flit 0, and PEER_RESTART only when A's INITs reach it
      if (init_reaches_b) begin
        expect_true(
            rise_b >= 0 && rise_b <= d_ab + FLIT_BEATS + 14, $sformatf(
            "B retrain_req %0d cycles after A's reset, bound %0d", rise_b, d_ab + FLIT_BEATS + 14));
        read_status_port(END_B, STATUS_LINK_UP | STATUS_PEER_RESTART, "at B");
        read_nonzero(END_B, PEER_RESTARTS, "at B");
      end else begin
        expect_true(env.check[END_B].retrain_rose_at < 0, "B raised retrain_req");
        read_status_port(END_B, STATUS_LINK_UP, "at B");
        read_zero(END_B, PEER_RESTARTS, "at B");
        read_nonzero(END_B, RX_BAD, "at B");
      end
      read_zero(END_B, NO_INIT, "at B");
      env.read_all_counters(END_A);
      env.read_all_counters(END_B);

      // Only the old flit 0 reached B's protocol layer. The new flits wait
      // at A, which is not up, and are lost at the reset of both ends.
      delivered_before = env.stream[END_A].delivered;
      env.wait_cycles(2 * (d_ab + d_ba) + PROCESS_LAG);
      expect_true(
          env.stream[END_A].delivered == 1 && delivered_before == 1, $sformatf(
          "B delivered %0d flits from A, expected the old flit 0 alone", env.stream[END_A].delivered
          ));
      expect_true(env.stream[END_A].offered == 4, $sformatf(
                  "A took %0d flits, expected 4", env.stream[END_A].offered));
      expect_true(env.vif[END_A].retrain_req === 1'b1 && env.vif[END_A].link_up === 1'b0,
                  "A no longer waiting with retrain_req high");

      to_b.pass_all = 1;
      both_restart((FLIT_BEATS > 2) ? 200 : 100);
      print_figures();
    endtask

    // Cycles from a reset to the first rise of retrain_req, -1 for none
    function longint rise_after(int e, longint reset_end);
      if (env.check[e].retrain_rose_at < 0) return -1;
      return env.check[e].retrain_rose_at - reset_end;
    endfunction

    function void send_from_a(int flits);
      env.traffic[END_A].start(TRAFFIC_SATURATED, flits);
    endfunction
  endclass

  function automatic acf_link_test create_restart_test(string name, acf_link_env env);
    test_restart_alone alone;
    test_restart_skewed skewed;
    test_murphi_lone_start lone_start;
    case (name)
      "restart_a_traffic": alone = new(env, name, END_A, BEFORE_TRAFFIC);
      "restart_b_traffic": alone = new(env, name, END_B, BEFORE_TRAFFIC);
      "restart_a_idle": alone = new(env, name, END_A, BEFORE_IDLE);
      "restart_b_idle": alone = new(env, name, END_B, BEFORE_IDLE);
      "restart_a_full": alone = new(env, name, END_A, BEFORE_FULL);
      "restart_b_full": alone = new(env, name, END_B, BEFORE_FULL);
      "restart_skewed": begin
        skewed = new(env);
        return skewed;
      end
      "murphi_lone_start", "murphi_lone_start_init": begin
        lone_start = new(env, name, name == "murphi_lone_start_init");
        return lone_start;
      end
      default: return null;
    endcase
    return alone;
  endfunction

endpackage
