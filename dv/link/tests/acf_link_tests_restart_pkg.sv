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

  function automatic acf_link_test create_restart_test(string name, acf_link_env env);
    test_restart_alone  alone;
    test_restart_skewed skewed;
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
      default: return null;
    endcase
    return alone;
  endfunction

endpackage
