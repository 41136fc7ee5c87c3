// Link tests of the selective replay queue

package acf_link_tests_replay_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;
  import acf_link_tests_errors_pkg::*;

  // Rules, plus what passes on the line: selective requests and replays
  // by sequence number, a trigger (the first payload flit or NOP that
  // carries a given seq), one request to lose and requests to forge into
  // NOPs
  class acf_link_replay_hook extends acf_link_rule_hook;
    longint requests[int][$];
    longint replays[int][$];
    int replay_order[$];
    int lose_seq;
    int trigger_seq;
    bit triggered;
    int forge[$];

    function new();
      lose_seq = -1;
      trigger_seq = -1;
      triggered = 0;
    endfunction

    function void clear_seen();
      requests.delete();
      replays.delete();
      replay_order.delete();
    endfunction

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      int kind;
      kind = super.fate(cycle, f, hdr, copy, gap);
      if (kind == FAULT_NONE && hdr.kind == TYPE_NOP && forge.size() > 0) begin
        hdr.req_valid = 1;
        hdr.req_kind = REQ_SELECTIVE;
        hdr.req_seq = forge.pop_front();
        f[HDR_W-1:0] = encode_header(hdr);
        kind = FAULT_FORGE;
      end
      if (kind == FAULT_NONE && hdr.kind != TYPE_INIT && hdr.req_valid &&
          hdr.req_kind == REQ_SELECTIVE && hdr.req_seq == lose_seq) begin
        lose_seq = -1;
        return FAULT_POISON;
      end
      if (kind != FAULT_NONE && kind != FAULT_FORGE) return kind;

      if (hdr.kind != TYPE_INIT && hdr.req_valid && hdr.req_kind == REQ_SELECTIVE)
        requests[hdr.req_seq].push_back(cycle);
      if (hdr.kind == TYPE_PAYLOAD && copy > 0) begin
        replays[hdr.seq].push_back(cycle);
        replay_order.push_back(hdr.seq);
      end
      if ((hdr.kind == TYPE_PAYLOAD && copy == 0 || hdr.kind == TYPE_NOP) && hdr.seq == trigger_seq)
        triggered = 1;
      return kind;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Repeated and out-of-order selective requests. First, A's line stops
  // while B has holes open, so B's re-request timer asks again for flits
  // still queued in A, and B's first request for the lowest hole is lost
  // so that it arrives after the others. Then, at full size only, forged
  // requests fill A's queue out of order, with merges, and overflow it.
  //--------------------------------------------------------------------
  class test_err_req_merge extends acf_link_directed;
    acf_link_replay_hook to_b;
    acf_link_replay_hook to_a;

    function new(acf_link_env env);
      super.new(env, "err_req_merge");
      to_b = new();
      to_a = new();
      hook[END_A] = to_b;
      hook[END_B] = to_a;
      env.channel[END_A].hook = to_b;
      env.channel[END_B].hook = to_a;
    endfunction

    task wait_trigger(int budget);
      while (!to_b.triggered && budget > 0) begin
        env.wait_cycles(1);
        budget--;
      end
      expect_true(to_b.triggered, $sformatf("seq %0d never left A", to_b.trigger_seq));
    endtask

    // A request reached A well before the replay that answers it
    function int requests_before(int s, longint replay_cycle);
      int n;
      longint sent[$];
      n = 0;
      if (!to_a.requests.exists(s)) return 0;
      sent = to_a.requests[s];
      foreach (sent[i])
      if (sent[i] + env.channel[END_B].delay + FLIT_BEATS + REQ_LAG + PICK_WINDOW < replay_cycle)
        n++;
      return n;
    endfunction

    virtual task run();
      int first, step, holes, round_trip, req_timeout;
      int targets[$];
      longint prior_replays, prior_drops, value;

      // Holes in A's flits to B, one lost request
      if (FLIT_BEATS > 2) begin
        first = 20;
        step = 4;
        holes = 3;
        round_trip = 160;
      end else begin
        first = 5;
        step = 2;
        holes = 2;
        round_trip = 60;
      end
      req_timeout = round_trip / 2;
      for (int k = 0; k < holes; k++) begin
        targets.push_back(first + k * step);
        void'(to_b.add(make_rule(FAULT_POISON, TYPE_PAYLOAD, first + k * step, -1, 1, 1)));
      end
      to_a.lose_seq = first;
      to_b.trigger_seq = targets[holes-1] + 1;

      env.set_round_trip(round_trip);
      env.set_both(REG_REPLAY_TIMEOUT, 16'hFFFF);
      env.write_reg(END_B, REG_REQ_TIMEOUT, req_timeout);
      bring_up();
      send_from(END_A, (FLIT_BEATS > 2) ? 60 : 12);
      wait_trigger(20_000);

      // B asks again every REQ_TIMEOUT while A cannot send. Its late
      // requests must land before A's line runs again.
      env.channel[END_A].ready_mode = READY_NEVER;
      env.wait_cycles(2 * round_trip + 5 * req_timeout);
      env.write_reg(END_B, REG_REQ_TIMEOUT, 16'hFFFF);
      env.wait_cycles(env.channel[END_B].delay + 4 * FLIT_BEATS + 2 * req_timeout);
      env.channel[END_A].ready_mode = READY_ALWAYS;
      env.wait_cycles(2 * round_trip);

      foreach (targets[k]) begin
        int s;
        s = targets[k];
        expect_true(to_b.replays.exists(s) && to_b.replays[s].size() == 1,
                    $sformatf("flit %0d replayed %0d times, expected once", s,
                              to_b.replays.exists(s) ? to_b.replays[s].size() : 0));
        if (!to_b.replays.exists(s)) continue;
        // A merge: two requests for a flit reached A before its one replay
        if (s != first)
          expect_true(requests_before(s, to_b.replays[s][0]) >= 2,
                      $sformatf("no repeated request for %0d while it was queued", s));
      end
      expect_true(to_b.replay_order.size() == holes && to_b.replay_order[0] == first,
                  $sformatf("replays did not start with the oldest flit %0d", first));
      for (int k = 1; k < to_b.replay_order.size(); k++)
      expect_true(seq_sub(to_b.replay_order[k], first) > seq_sub(to_b.replay_order[k-1], first),
                  "selective replays out of flit order");
      if (to_a.requests.exists(first) && to_a.requests.exists(targets[1]))
        expect_true(to_a.requests[first][0] > to_a.requests[targets[1]][0],
                    "the request for the oldest hole did not arrive out of flit order");
      expect_true(env.check[END_A].sel_merges > 0, "the model saw no merged request");
      finish();
      expect_count(END_A, TX_REPLAYS, holes, holes);
      expect_count(END_A, REQ_DROPS, 0, 0);
      expect_count(END_B, RX_DUPS, 0, 0);
      if (REQ_DEPTH >= TX_FLITS) return;

      // Forged requests for A's last flits, which stay held while A's line
      // is stopped: eight distinct flits out of order with three merges,
      // then three more distinct flits that find the queue full
      prior_replays = env.check[END_A].sent_replays;
      env.read_counter(END_A, REQ_DROPS, prior_drops);
      to_b.clear_seen();
      env.set_round_trip(900);
      send_from(END_A, 400);
      env.wait_cycles(1500);
      env.channel[END_A].ready_mode = READY_NEVER;
      env.wait_cycles(PROCESS_LAG + 8);
      begin
        int offsets[$] = '{3, 9, 5, 3, 1, 12, 7, 9, 2, 11, 4, 5, 10, 6};
        int n;
        n = env.check[END_A].next;
        foreach (offsets[i]) to_a.forge.push_back(seq_sub(n, offsets[i]));
        targets = '{seq_sub(n, 12), seq_sub(n, 11), seq_sub(n, 9), seq_sub(n, 7),
                    seq_sub(n, 5), seq_sub(n, 3), seq_sub(n, 2), seq_sub(n, 1)};
      end
      while (to_a.forge.size() > 0) env.wait_cycles(1);
      env.wait_cycles(env.channel[END_B].delay + 4 * FLIT_BEATS);
      env.channel[END_A].ready_mode = READY_ALWAYS;
      env.wait_cycles(400);

      expect_true(to_b.replay_order.size() == targets.size(),
                  $sformatf("%0d flits replayed from a full queue, expected %0d",
                            to_b.replay_order.size(), targets.size()));
      foreach (targets[k])
      if (k < to_b.replay_order.size())
        expect_true(to_b.replay_order[k] == targets[k],
                    $sformatf("replay %0d is flit %0d, expected %0d in flit order", k,
                              to_b.replay_order[k], targets[k]));
      finish();
      env.read_counter(END_A, TX_REPLAYS, value);
      expect_true(value == holes + targets.size(),
                  $sformatf("A TX_REPLAYS %0d, expected %0d", value, holes + targets.size()));
      env.read_counter(END_A, REQ_DROPS, value);
      expect_true(value - prior_drops == 3,
                  $sformatf("A REQ_DROPS rose by %0d, expected 3", value - prior_drops));
      expect_count(END_B, RX_DUPS, targets.size(), targets.size());
      expect_true(env.check[END_A].sent_replays - prior_replays == targets.size(),
                  "replays seen by the checker differ from the queued flits");
    endtask
  endclass

  function automatic acf_link_test create_replay_test(string name, acf_link_env env);
    test_err_req_merge merge;
    case (name)
      "err_req_merge": begin
        merge = new(env);
        return merge;
      end
      default: return null;
    endcase
  endfunction

endpackage
