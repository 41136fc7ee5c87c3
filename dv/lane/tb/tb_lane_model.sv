// Reference model, line decoder and channel checked against each other

`timescale 1ns / 1fs

`include "acf_lane_tb_defs.svh"

module tb_lane_model;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;

  acf_lane_rng rng;
  acf_lane_tx_model tx;
  acf_lane_line_decoder decoder;
  acf_lane_channel channel;
  acf_lane_rx_model model;
  tx_beat_t accepted[$];
  tx_cycle_t sent[$];
  longint cycle;
  bit sending;
  int gap_percent;
  int word_left;

  function automatic void check(bit ok, string msg);
    acf_lane_log::check(ok, msg);
  endfunction

  //--------------------------------------------------------------------
  // Line code
  //--------------------------------------------------------------------
  function automatic void line_code();
    word_t   symbols[4];
    labels_t labels;
    symbols = '{SYM_TRAIN, SYM_IDLE, SYM_DATA, SYM_SOC};

    // Framing symbols and their decode
    for (int a = 0; a < 4; a++) begin
      check(frame_decode(symbols[a]) == a, "a symbol does not decode to itself");
      for (int b = a + 1; b < 4; b++)
      check(distance(symbols[a], symbols[b]) >= 6, $sformatf(
            "symbols 0x%03h and 0x%03h closer than 6", symbols[a], symbols[b]));
      for (int i = 0; i < LANE_W; i++)
      for (int k = i + 1; k < LANE_W; k++)
      check(frame_decode(symbols[a] ^ word_t'((1 << i) | (1 << k))) == a,
            "two bit errors change a framing symbol");
    end
    check(frame_decode(SYM_DATA ^ 10'h007) == FRAME_BAD, "three bit errors still decode");

    // Sync word against its own shifts
    for (int s = 1; s < 10; s++) begin
      int differ;
      differ = 0;
      for (int i = 0; i + s < 20; i++) if (SYNC_WORD[i+s] != SYNC_WORD[i]) differ++;
      check(differ >= 8, $sformatf("sync word shifted by %0d differs in %0d bits", s, differ));
    end

    // Sync word against every window of the framing symbol stream
    for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++)
    for (int c = 0; c < 4; c++)
    for (int o = 0; o < LANE_W; o++) begin
      bit [29:0] stream;
      bit [19:0] window;
      stream = {symbols[c], symbols[b], symbols[a]};
      window = stream[o+:20];
      check($countones(window ^ SYNC_WORD) >= 6, "sync word near a framing window");
    end

    // Label words
    for (int l = 0; l < 64; l++) begin
      check(label_of(label_word(l)) == ((l < PHYS_LANES) ? l : -1), $sformatf(
            "label word %0d fails its own check", l));
      for (int m = l + 1; m < 64; m++)
      check($countones(label_word(l) ^ label_word(m)) >= 5, "label words closer than 5");
    end

    // Sync word in no lane's PRBS at the default period
    for (int l = 0; l < PHYS_LANES; l++) begin
      bit [22:0] state;
      bit [19:0] window;
      int found, bits;
      state  = prbs_seed(l);
      window = '0;
      found  = 0;
      bits   = 0;
      for (int w = 0; w < 2048 - MARKER_BEATS; w++) begin
        word_t word;
        word = prbs_word(state);
        for (int i = 0; i < LANE_W; i++) begin
          window = {word[i], window[19:1]};
          bits++;
          if (bits >= 20 && window == SYNC_WORD) found++;
        end
      end
      check(found == 0, $sformatf("sync word in the PRBS of label %0d", l));
    end

    // Repair map: the example of lane 5 failed, and none failed
    labels = repair_labels(repair_value({5}));
    for (int p = 0; p < PHYS_LANES; p++) begin
      int expected;
      if (p < 5) expected = p;
      else if (p == 5) expected = 33;
      else if (p < 34) expected = p - 1;
      else expected = 34;
      check(int'(labels[p]) == expected, $sformatf(
            "lane %0d carries label %0d with lane 5 failed", p, labels[p]));
    end
    labels = repair_labels('0);
    for (int p = 0; p < PHYS_LANES; p++) check(int'(labels[p]) == p, "identity map");
    labels = repair_labels(repair_value({34, 0}));
    check(labels[0] == 33 && labels[1] == 0 && labels[33] == 32 && labels[34] == 34,
          "map with lanes 34 and 0 failed");
    check(repair_legal(repair_value({3, 9})), "legal repair set refused");
    check(!repair_legal(repair_value({3, 3})), "a lane named twice passes");
    check(!repair_legal(repair_value({35})), "a lane out of range passes");
    check(repair_legal(32'h0000_0303), "disabled fields are checked");
  endfunction

  //--------------------------------------------------------------------
  // Line of one end through the channel into the model
  //--------------------------------------------------------------------
  task automatic run_cycles(longint count, bit rst_n = 1);
    repeat (count) begin
      tx_cycle_t rec;
      bit take, soc, ready;
      beat_t data;
      ready = rst_n && tx.ready_next();
      if (!rst_n) accepted.delete();
      take = rst_n && sending && ready && !rng.chance(gap_percent);
      soc  = 0;
      data = rng.beat();
      if (take) begin
        soc = (word_left == 0);
        word_left = soc ? rng.range(0, 16) : word_left - 1;
        accepted.push_back('{cycle: cycle, id: 0, soc: soc, data: data});
      end
      tx.step(cycle, rst_n, take, soc, data, rec);
      check(rec.ready == ready, $sformatf("ready of cycle %0d differs from its prediction", cycle));
      decoder.step(cycle, rst_n, rec.line);
      while (decoder.beats.size() > 0) begin
        line_beat_t b;
        tx_beat_t   a;
        b = decoder.beats.pop_front();
        check(accepted.size() > 0, "decoder found a beat never accepted");
        if (accepted.size() == 0) continue;
        a = accepted.pop_front();
        check(b.cycle - a.cycle == TX_LATENCY && b.data == a.data && b.soc == a.soc, $sformatf(
              "decoded beat of cycle %0d differs from the beat accepted in cycle %0d",
              b.cycle,
              a.cycle
              ));
      end
      if (rec.kind == LINE_DATA) sent.push_back(rec);
      channel.sample(cycle, rec.line);
      model.push_tx(rec);
      model.advance();
      cycle++;
      #1;
    end
  endtask

  // Expected beats after a given far cycle against the beats sent
  function automatic void compare_items(longint from, longint upto, int erased_lane, string what);
    int checked;
    checked = 0;
    while (sent.size() > 0 && sent[0].cycle < from) void'(sent.pop_front());
    while (model.items.size() > 0 && model.items[0].t < from) void'(model.items.pop_front());
    while (sent.size() > 0 && sent[0].cycle <= upto && model.items.size() > 0) begin
      rx_item_t it;
      tx_cycle_t s;
      mask_t erased;
      s = sent.pop_front();
      it = model.items.pop_front();
      erased = (erased_lane >= 0) ? mask_t'(1) << erased_lane : '0;
      check(it.t == s.cycle && it.id == s.id && it.soc == s.soc && !it.optional, $sformatf(
            "%s: expected beat of cycle %0d is not the beat sent in cycle %0d", what, it.t, s.cycle
            ));
      check(it.must == erased && it.may == '0 && it.changed == '0, $sformatf(
            "%s: beat of cycle %0d must 0x%08h may 0x%08h changed 0x%08h",
            what,
            it.t,
            it.must,
            it.may,
            it.changed
            ));
      for (int l = 0; l < DATA_LANES; l++)
      if (l != erased_lane)
        check(symbol(it.data, l) == symbol(s.data, l), $sformatf(
              "%s: symbol %0d of cycle %0d", what, l, it.t));
      checked++;
    end
    check(checked > 100, $sformatf("%s: only %0d beats compared", what, checked));
  endfunction

  function automatic void new_line(int seed);
    rng = new(seed);
    tx = new("model transmit");
    decoder = new("model");
    channel = new("model channel", null, null, rng);
    model = new("model receive", channel.record);
    accepted.delete();
    sent.delete();
    cycle = 0;
    sending = 0;
    gap_percent = 20;
    word_left = 0;
  endfunction

  // The channel puts the far end's word t on receive lane r at its delay
  function automatic void channel_words();
    int checked;
    checked = 0;
    for (longint t = cycle - 200; t < cycle - 20; t++)
    for (int r = 0; r < PHYS_LANES; r++) begin
      tx_cycle_t x;
      x = model.tx_at(t);
      if (channel.mode[r] != CH_NORMAL) continue;
      check(channel.record.aligned(r, t, channel.delay_of(r)) == lane_word(x.line, channel.source[r]
            ), $sformatf("channel lane %0d word %0d", r, t));
      checked++;
    end
    check(checked > 1000, "channel words not compared");
  endfunction

  initial begin
    longint mark;
    int framing_rx, dead_rx, dead_label, far_rx;

    line_code();

    // Clean line with skew and wiring, then a dead data lane
    new_line(11);
    for (int r = 0; r < PHYS_LANES; r++) channel.set_skew(r, rng.range(0, 39));
    channel.set_phase(7);
    channel.shuffle();
    model.add_event(0, EV_RESET_END);
    run_cycles(5, 0);
    run_cycles(9 * AM_PERIOD + 200);
    channel_words();
    check(model.framing_source() >= 0, "model has no framing lane after nine periods");
    check(decoder.markers >= 5, "decoder found no markers");
    tx.request(cycle, 1, '0);
    run_cycles(AM_PERIOD + 20);
    check(tx.active, "transmit model not in ACTIVE");
    sending = 1;
    mark = cycle;
    run_cycles(10 * AM_PERIOD);
    compare_items(mark + 40, cycle - 100, -1, "clean line");

    dead_label = rng.range(0, DATA_LANES - 1);
    for (int r = 0; r < PHYS_LANES; r++) if (channel.source[r] == dead_label) dead_rx = r;
    channel.set_mode(dead_rx, CH_NOISE);
    mark = cycle;
    run_cycles(8 * AM_PERIOD);
    compare_items(mark + 4 * AM_PERIOD, cycle - 100, dead_label, "dead lane");
    check(model.state[dead_rx] == LANE_OFF, "dead lane still locked in the model");

    // Undecodable framing word on one beat, then two within 8 beats
    channel.set_mode(dead_rx, CH_NORMAL);
    run_cycles(6 * AM_PERIOD);
    framing_rx = model.framing_source();
    begin
      longint t, undecodable_before;
      int stops;
      t = cycle + 30;
      while (tx.position_at(t) < 8 || tx.position_at(t) > AM_PERIOD - 20) t++;
      for (int b = 0; b < 4; b++) channel.flip_tx(framing_rx, t, b);
      undecodable_before = model.undecodable;
      run_cycles(200);
      check(model.undecodable == undecodable_before + 1,
            "model did not decode the damaged framing word");
      while (model.items.size() > 0 && model.items[0].t < t) void'(model.items.pop_front());
      check(
          model.items.size() > 0 && model.items[0].kind == ITEM_ERASED &&
                model.items[0].t == t && model.items[0].soc && model.items[0].must == '1,
          "no erased beat for an undecodable framing word");
      stops = model.stops;
      t = cycle + 30;
      while (tx.position_at(t) < 8 || tx.position_at(t) > AM_PERIOD - 20) t++;
      for (int b = 0; b < 4; b++) channel.flip_tx(framing_rx, t, b);
      for (int b = 0; b < 4; b++) channel.flip_tx(framing_rx, t + 3, b + 5);
      run_cycles(AM_PERIOD + 200);
      check(model.stops == stops + 1, "second undecodable word within 8 beats did not stop");
      while (model.items.size() > 0 && model.items[0].t < t) void'(model.items.pop_front());
      check(model.items.size() > 0 && model.items[0].t == t && model.items[0].kind == ITEM_ERASED,
            "no erased beat for the first of two undecodable words");
      while (model.items.size() > 0 && model.items[0].t < t + 3) void'(model.items.pop_front());
      check(model.items.size() > 0, "delivery never resumed after a stop");
      if (model.items.size() > 0) begin
        longint next_marker;
        next_marker = t;
        while (tx.position_at(next_marker) != 0) next_marker++;
        check(
            model.items[0].soc && model.items[0].t > next_marker + 3 &&
                  model.items[0].kind == ITEM_BEAT,
            $sformatf(
            "delivery resumed at cycle %0d, soc %0b, marker at %0d",
            model.items[0].t,
            model.items[0].soc,
            next_marker
            ));
      end
    end

    // The far end alone is reset in mid-traffic: the lanes lose their
    // markers, every lane restarts, and the new schedule is followed
    begin
      longint restarts_before;
      restarts_before = model.restarts;
      run_cycles(7, 0);
      tx.request(cycle, 1, '0);
      run_cycles(14 * AM_PERIOD);
      check(model.restarts > restarts_before, "no restart after the far end's reset");
      check(
          model.framing_source() >= 0 && model.t_valid && model.grid ==
                ((cycle - 1 - tx.position_at(
          cycle - 1)) % AM_PERIOD), $sformatf(
          "model grid %0d does not follow the far end's new markers", model.grid));
      mark = cycle;
      run_cycles(4 * AM_PERIOD);
      compare_items(mark, cycle - 100, -1, "after a reset of the far end");
    end

    // A data lane 55 UI behind the framing lane is out of range
    new_line(12);
    for (int r = 0; r < PHYS_LANES; r++) channel.set_skew(r, rng.range(0, 20));
    framing_rx = FRAMING_LABEL;
    channel.set_skew(framing_rx, 0);
    far_rx = rng.range(0, DATA_LANES - 1);
    channel.set_skew(far_rx, 55);
    model.add_event(0, EV_RESET_END);
    run_cycles(5, 0);
    tx.request(cycle, 1, '0);
    sending = 1;
    run_cycles(9 * AM_PERIOD + 200);
    check(model.lane_out_of_range(far_rx), "lane 55 UI late is not out of range");
    mark = cycle;
    run_cycles(4 * AM_PERIOD);
    compare_items(mark, cycle - 100, far_rx, "lane out of range");

    $display("tb_lane_model: %0d passed, %0d failed", acf_lane_log::checks, acf_lane_log::errors);
    if (acf_lane_log::errors > 0) $error("%0d errors", acf_lane_log::errors);
    $finish;
  end

endmodule
