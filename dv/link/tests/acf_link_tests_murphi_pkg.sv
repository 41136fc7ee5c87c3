// Link tests from the counterexamples of the protocol models

package acf_link_tests_murphi_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;
  import acf_link_tests_errors_pkg::*;

  // Register reset values that the tests below rely on
  localparam int HOLDOFF_RESET = 1024;

  // The delivery count the checker has seen, PROCESS_LAG cycles behind
  // the ports. wait_quiet can return before the last flits taken reach
  // the checker, so a test that counts deliveries waits for them first.
  task automatic wait_delivered(acf_link_test test, int from, longint count, int budget);
    while (budget > 0 && test.env.stream[from].delivered < count) begin
      test.env.wait_cycles(1);
      budget--;
    end
    test.expect_true(test.env.stream[from].delivered >= count, $sformatf(
                     "%0d flits from %s delivered, expected %0d",
                     test.env.stream[from].delivered,
                     end_name(
                         from
                     ),
                     count
                     ));
  endtask

  //--------------------------------------------------------------------
  // Exact beat sequences into end A. B's own flits are kept off the line
  // while the sequence plays, and the first copy of B's flit 0 is kept as
  // the good copy to build the sequence from.
  //--------------------------------------------------------------------
  class acf_link_script_hook extends acf_link_fault_hook;
    bit mute;
    bit have;
    flit_t good;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (!mute) return FAULT_NONE;
      if (!have && hdr.kind == TYPE_PAYLOAD && hdr.seq == 0 && copy == 0) begin
        good = f;
        have = 1;
      end
      return FAULT_DROP;
    endfunction
  endclass

  class acf_link_beat_script extends acf_link_directed;
    acf_link_script_hook script;
    flit_t good;
    flit_t corrupt;
    longint start;
    longint last_due;

    function new(acf_link_env env, string name);
      super.new(env, name);
      script = new();
      script.mute = 0;
      script.have = 0;
      env.channel[END_B].hook = script;
    endfunction

    // Link up with D = H = 0 at A, B's flit 0 taken off the line, and
    // nothing of B's left in flight
    task prepare();
      int budget;
      env.set_round_trip(100);
      bring_up();
      script.mute = 1;
      send_from(END_B, 1);
      budget = 2000;
      while (budget > 0 && !(script.have && env.channel[END_B].empty())) begin
        env.wait_cycles(1);
        budget--;
      end
      expect_true(script.have, "B never sent flit 0");
      good = script.good;
      corrupt = good;
      corrupt[LINE_W+3] ^= 1'b1;
      expect_true(acf_link_crc::check(good) && !acf_link_crc::check(corrupt),
                  "good copy fails or corrupt copy passes the CRC");
      env.wait_cycles(20);
      start = env.cycle + 4;
      last_due = start;
    endtask

    // Beat b of flit f in cycle start + at
    function void put(int at, flit_t f, int b, bit poison = 0);
      env.channel[END_B].put_beat(f[b*LINE_W+:LINE_W], b == 0, poison, start + at);
      if (start + at > last_due) last_due = start + at;
    endfunction

    // Waits until the checker has seen the sequence and its outcome.
    // Returns the flits delivered to A so far.
    task settle(output longint delivered);
      while (env.cycle <= last_due) env.wait_cycles(1);
      env.wait_cycles(40 + PROCESS_LAG);
      delivered = env.stream[END_B].delivered;
      $display("%s: %0d delivered at A after the sequence", name, delivered);
    endtask

    // Counters at A while B is still off the line
    task expect_window(longint bad, longint dups, longint discards);
      expect_count(END_A, RX_BAD, bad, bad);
      expect_count(END_A, RX_DUPS, dups, dups);
      expect_count(END_A, RX_DISCARDS, discards, discards);
      expect_count(END_A, REQ_SEL, 1, 1);
      expect_count(END_A, REQ_GBN, 0, 0);
      expect_true(env.check[END_A].sel_requests[0] == 1, $sformatf(
                  "A asked for flit 0 %0d times", env.check[END_A].sel_requests[0]));
    endtask

    task release_line();
      script.mute = 0;
      wait_delivered(this, END_B, 1, 8000);
      finish();
      expect_true(env.stream[END_B].delivered == 1, $sformatf(
                  "A delivered %0d flits, expected flit 0 once", env.stream[END_B].delivered));
      expect_true(env.stream[END_A].delivered == 0, "B delivered a flit A never offered");
    endtask

    function bit formal_size();
      expect_true(FLIT_BEATS == 2, "the beat sequence needs FLIT_BEATS = 2 (formal size)");
      return FLIT_BEATS == 2;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Gate without the claim test: two cut copies of flit 0, then a good one.
  // The second copy finds the first one's claim and must not take the
  // slot, so the good copy is written once the first claim is released.
  //--------------------------------------------------------------------
  class test_murphi_cut_claim extends acf_link_beat_script;
    function new(acf_link_env env);
      super.new(env, "murphi_cut_claim");
    endfunction

    virtual task run();
      longint delivered;
      if (!formal_size()) return;
      prepare();
      put(0, good, 0, 1);
      put(1, good, 0, 1);
      put(4, good, 0);
      put(5, good, 1);
      settle(delivered);
      // The good copy is discarded only if the first claim is still held
      // at its gate, which the specification leaves to the block
      expect_window(2, 0, (delivered == 1) ? 0 : 1);
      release_line();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Good flit not written: a good copy of 0 that cuts a bad one finds the
  // slot claimed, becomes a hole and must not make the slot valid. A bad
  // copy then writes the slot, and the last good copy is delivered.
  //--------------------------------------------------------------------
  class test_murphi_unwritten_good extends acf_link_beat_script;
    function new(acf_link_env env);
      super.new(env, "murphi_unwritten_good");
    endfunction

    virtual task run();
      longint delivered;
      if (!formal_size()) return;
      prepare();
      put(0, good, 0, 1);
      put(1, good, 0);
      put(2, good, 1);
      put(4, corrupt, 0, 1);
      put(6, corrupt, 1);
      put(10, good, 0);
      put(11, good, 1);
      settle(delivered);
      // The last copy is a duplicate of the hole at 0 only if the bad
      // copy's claim is still held at its gate
      expect_window(2, (delivered == 1) ? 0 : 1, 1);
      release_line();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Old INIT with init_seen set in the line from A to B when both ends
  // are reset. The line delay is just below the hold-off.
  //--------------------------------------------------------------------
  class test_murphi_old_init extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "murphi_old_init");
    endfunction

    virtual task run();
      int budget, old_inits, up_early;
      longint value, reset_end;
      env.set_round_trip(2 * (HOLDOFF_RESET - 24) + 2 * FLIT_BEATS + 12);
      expect_true(
          env.channel[END_A].delay < HOLDOFF_RESET && env.channel[END_B].delay < HOLDOFF_RESET,
          "line delay not below the hold-off");

      // A sends INITs with init_seen set until it is up, so resetting both
      // ends as A comes up leaves a line full of them
      budget = 8000;
      while (budget > 0 && env.vif[END_A].link_up !== 1'b1) begin
        env.wait_cycles(1);
        budget--;
      end
      expect_true(budget > 0, "A did not come up");
      env.reset_ends(1, 1, 5);
      reset_end = env.cycle;
      old_inits = 0;
      foreach (env.channel[END_A].line[i]) begin
        link_header_t hdr;
        if (!env.channel[END_A].line[i].sof) continue;
        hdr = decode_header(env.channel[END_A].line[i].data[HDR_W-1:0]);
        if (hdr.kind == TYPE_INIT && hdr.init_seen) old_inits++;
      end
      $display("%s: %0d INITs with init_seen in the line from A at the reset", name, old_inits);
      expect_true(old_inits > 0, "no INIT with init_seen left in the line");

      // Nothing that arrives within the hold-off may bring an end up
      up_early = 0;
      while (env.cycle < reset_end + HOLDOFF_RESET) begin
        env.wait_cycles(1);
        if (env.vif[END_A].link_up === 1'b1 || env.vif[END_B].link_up === 1'b1) up_early++;
      end
      expect_true(up_early == 0, $sformatf("link_up high in %0d cycles of the hold-off", up_early));

      bring_up();
      traffic_both(TRAFFIC_SATURATED, 200);
      wait_delivered(this, END_A, 200, 400_000);
      wait_delivered(this, END_B, 200, 10_000);
      finish();
      expect_true(env.stream[END_A].delivered == 200 && env.stream[END_B].delivered == 200,
                  $sformatf(
                  "delivered %0d and %0d after the reset, expected 200 each",
                  env.stream[END_A].delivered,
                  env.stream[END_B].delivered
                  ));
      env.read_counter(END_B, RX_IGNORED, value);
      expect_true(value >= old_inits, $sformatf(
                  "B RX_IGNORED %0d with %0d old INITs in the line", value, old_inits));
    endtask
  endclass

  //--------------------------------------------------------------------
  // Ack with a hole open: flit 0 of two is lost, flit 1 arrives. B's ack
  // must not move before the replay of 0 has arrived, and A must still
  // hold 0 when B asks for it.
  //--------------------------------------------------------------------
  class acf_link_lose_hook extends acf_link_fault_hook;
    int seq;
    longint lost_at;
    longint replay_at;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (hdr.kind != TYPE_PAYLOAD || hdr.seq != seq) return FAULT_NONE;
      if (copy == 0) begin
        lost_at = cycle;
        return FAULT_FLIP;
      end
      if (replay_at < 0) replay_at = cycle;
      return FAULT_NONE;
    endfunction
  endclass

  class acf_link_ack_watch extends acf_link_fault_hook;
    longint first_ack;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (first_ack < 0 && hdr.kind != TYPE_INIT && hdr.ack != SEQ_MASK) first_ack = cycle;
      return FAULT_NONE;
    endfunction
  endclass

  class test_murphi_ack_hole extends acf_link_directed;
    acf_link_lose_hook lose;
    acf_link_ack_watch watch;

    function new(acf_link_env env);
      super.new(env, "murphi_ack_hole");
      lose = new();
      lose.seq = 0;
      lose.lost_at = -1;
      lose.replay_at = -1;
      watch = new();
      watch.first_ack = -1;
      env.channel[END_A].hook = lose;
      env.channel[END_B].hook = watch;
    endfunction

    virtual task run();
      longint arrival;
      env.set_round_trip(100);
      bring_up();
      send_from(END_A, 2);
      wait_delivered(this, END_A, 2, 8000);
      finish();
      expect_true(lose.lost_at >= 0 && lose.replay_at >= 0, "flit 0 not lost and replayed");
      expect_true(watch.first_ack >= 0, "B never acknowledged");
      // Hook cycles are those of the last beat on line_tx
      arrival = lose.replay_at + env.channel[END_A].delay;
      expect_true(watch.first_ack - (FLIT_BEATS - 1) > arrival, $sformatf(
                  "B acked in the header of cycle %0d, the replay of 0 arrived at %0d",
                  watch.first_ack - (FLIT_BEATS - 1),
                  arrival
                  ));
      expect_true(env.stream[END_A].delivered == 2, "both flits not delivered");
      expect_count(END_A, REQ_DROPS, 0, 0);
      expect_count(END_B, RX_BAD, 1, 1);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Progress after a lost flit and a lost request. Only a timer can
  // recover, the re-request timer at B or the replay timer at A.
  //--------------------------------------------------------------------
  class acf_link_request_loss extends acf_link_fault_hook;
    int seq;
    bit done;

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      if (!done && hdr.kind != TYPE_INIT && hdr.req_valid && hdr.req_seq == seq) begin
        done = 1;
        return FAULT_FLIP;
      end
      return FAULT_NONE;
    endfunction
  endclass

  class test_murphi_lost_request extends acf_link_directed;
    localparam int REPLAY_TIMEOUT = 600;
    localparam int REQ_TIMEOUT = 400;
    acf_link_lose_hook lose;
    acf_link_request_loss loss;

    function new(acf_link_env env);
      super.new(env, "murphi_lost_request");
      lose = new();
      lose.seq = 1;
      lose.lost_at = -1;
      lose.replay_at = -1;
      loss = new();
      loss.seq = 1;
      loss.done = 0;
      env.channel[END_A].hook = lose;
      env.channel[END_B].hook = loss;
    endfunction

    virtual task run();
      longint round_trip, bound, delivered_at, value;
      env.set_round_trip(100);
      env.set_both(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT);
      env.set_both(REG_REQ_TIMEOUT, REQ_TIMEOUT);
      bring_up();
      send_from(END_A, 2);
      wait_delivered(this, END_A, 2, 8000);
      finish();
      expect_true(lose.lost_at >= 0 && loss.done, "flit 1 or the request for it not lost");
      expect_true(env.stream[END_A].delivered == 2, "both flits not delivered");

      // Replay timer bound: an ack move at most a round trip after the
      // loss, the expiry, the replay leaving and crossing the line
      round_trip = 2 * env.channel[END_A].delay + 2 * FLIT_BEATS + 12;
      bound = lose.lost_at + round_trip + REPLAY_TIMEOUT + 8 + 2 * FLIT_BEATS + 8 +
          env.channel[END_A].delay + FLIT_BEATS + 6 + 16;
      delivered_at = env.check[END_B].delivered_at[1];
      expect_true(
          delivered_at >= 0 && delivered_at <= bound, $sformatf(
          "flit 1 delivered at %0d, lost at %0d, bound %0d", delivered_at, lose.lost_at, bound));
      env.read_counter(END_B, REQ_SEL, value);
      $display("%s: flit 1 lost at %0d, delivered at %0d; B REQ_SEL %0d", name, lose.lost_at,
               delivered_at, value);
      env.read_counter(END_A, EXPIRIES, value);
      $display("%s: A EXPIRIES %0d", name, value);
    endtask
  endclass

  function automatic acf_link_test create_murphi_test(string name, acf_link_env env);
    test_murphi_cut_claim cut_claim;
    test_murphi_unwritten_good unwritten_good;
    test_murphi_old_init old_init;
    test_murphi_ack_hole ack_hole;
    test_murphi_lost_request lost_request;
    case (name)
      "murphi_cut_claim": begin
        cut_claim = new(env);
        return cut_claim;
      end
      "murphi_unwritten_good": begin
        unwritten_good = new(env);
        return unwritten_good;
      end
      "murphi_old_init": begin
        old_init = new(env);
        return old_init;
      end
      "murphi_ack_hole": begin
        ack_hole = new(env);
        return ack_hole;
      end
      "murphi_lost_request": begin
        lost_request = new(env);
        return lost_request;
      end
      default: return null;
    endcase
  endfunction

endpackage
