// Link top-level tests, one class each, picked by name with +TEST

package acf_link_tests_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;

  class acf_link_test;
    acf_link_env env;
    string name;
    int checks;
    int crc_vectors;

    function new(acf_link_env env, string name);
      this.env = env;
      this.name = name;
      checks = 0;
      crc_vectors = 0;
    endfunction

    virtual function longint cycle_budget();
      return 400_000;
    endfunction

    virtual task run();
    endtask

    task run_all();
      int holdoff;
      crc_check();
      env.reset_ends(1, 1, 4);
      if ($value$plusargs("INIT_HOLDOFF=%d", holdoff)) env.set_both(REG_INIT_HOLDOFF, holdoff);
      run();
      env.wait_cycles(PROCESS_LAG + 4);
      env.flush();
    endtask

    function void expect_true(bit condition, string msg);
      checks++;
      if (!condition) acf_link_log::error({name, ": ", msg});
    endfunction

    // A measured figure against its target
    function void measure(string what, real value, real target, bit at_least);
      bit ok;
      ok = at_least ? (value >= target) : (value <= target);
      $display("measure %s: %0.4f (target %s %0.4f) %s", what, value, at_least ? ">=" : "<=",
               target, ok ? "met" : "MISSED");
      expect_true(ok, $sformatf("%s %0.4f misses its target %0.4f", what, value, target));
    endfunction

    //------------------------------------------------------------------
    // CRC function against the generator's vectors, or against the two
    // examples of the specification when no vectors were given
    //------------------------------------------------------------------
    function void crc_check();
      string path, line, word;
      int fd, width, beats, crc_w;
      bit ours;
      if (!$value$plusargs("vectors=%s", path)) begin
        crc_examples();
        return;
      end
      fd = $fopen(path, "r");
      if (fd == 0) begin
        acf_link_log::error($sformatf("cannot open CRC vectors %s", path));
        return;
      end
      ours = 0;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", word) != 1) continue;
        if (word == "size") begin
          void'($sscanf(line, "size %d %d %d", width, beats, crc_w));
          ours = (width == LINE_W && beats == FLIT_BEATS && crc_w == CRC_W);
        end else if (ours && word == "check") begin
          bit [71:0] text;
          bit [63:0] expected, got;
          byte unsigned data[];
          void'($sscanf(line, "check %h %h", text, expected));
          data = new[9];
          for (int k = 0; k < 9; k++) data[k] = text[8*(8-k)+:8];
          got = acf_link_crc::bytes(data);
          crc_vectors++;
          if (got != expected)
            acf_link_log::error($sformatf("CRC check value 0x%016h, expected 0x%016h", got, expected
                                ));
        end else if (ours && word == "flit") begin
          flit_t f;
          bit [63:0] expected, got;
          void'($sscanf(line, "flit %h %h", f, expected));
          got = acf_link_crc::flit(f);
          crc_vectors++;
          if (got != expected)
            acf_link_log::error(
                $sformatf("CRC of vector %0d is 0x%0h, expected 0x%0h", crc_vectors, got, expected
                ));
        end
      end
      $fclose(fd);
      $display("crc: %0d vectors checked", crc_vectors);
      if (crc_vectors < 8) acf_link_log::error("too few CRC vectors for this build");
      checks += crc_vectors;
    endfunction

    function void crc_examples();
      link_header_t h;
      flit_t f;
      if (LINE_W != 320 || FLIT_BEATS != 8 || CRC_W != 64) begin
        $display("crc: no vectors given and no examples at this size");
        return;
      end
      h = '{default: 0};
      h.kind = TYPE_NOP;
      h.seq = 5;
      h.ack = 1023;
      f = '0;
      f[HDR_W-1:0] = encode_header(h);
      expect_true(f[63:0] == 64'h0FFC_0502, "NOP example header");
      expect_true(acf_link_crc::flit(f) == 64'hF338_5BC4_DC8E_334C, "NOP example CRC");
      h.kind = TYPE_PAYLOAD;
      h.seq = 3;
      h.ack = 6;
      h.req_valid = 1;
      h.req_seq = 2;
      f = '0;
      for (int k = 8; k < 312; k++) f[8*k+:8] = 8'(k);
      f[HDR_W-1:0] = encode_header(h);
      expect_true(f[63:0] == 64'h2018_0309, "payload example header");
      expect_true(acf_link_crc::flit(f) == 64'hDF78_E646_BA72_5FE9, "payload example CRC");
      crc_vectors = 2;
      $display("crc: no vectors given, the two examples of the specification checked");
    endfunction

    //------------------------------------------------------------------
    // Common steps
    //------------------------------------------------------------------
    task bring_up();
      env.wait_link_up();
    endtask

    task traffic_both(int mode, int flits = -1);
      env.traffic[END_A].start(mode, flits);
      env.traffic[END_B].start(mode, flits);
    endtask

    task finish();
      env.wait_quiet();
      read_counters();
    endtask

    task read_counters();
      fork
        env.read_all_counters(END_A);
        env.read_all_counters(END_B);
      join
    endtask

    function void print_figures();
      for (int e = 0; e < 2; e++) begin
        acf_link_end_check c;
        c = env.check[e];
        $display(
            "%s: sent %0d new, %0d replayed, %0d NOP, %0d INIT; peak window %0d, peak held %0d",
            c.name, c.sent_payload, c.sent_replays, c.sent_nops, c.sent_inits, c.window_peak(),
            c.tx_peak);
        $display("%s: channel %0d flits, %0d bad (flip %0d poison %0d cut %0d)",
                 env.channel[e].name, env.channel[e].flits, env.channel[e].faults,
                 env.channel[e].fault_kinds[FAULT_FLIP], env.channel[e].fault_kinds[FAULT_POISON],
                 env.channel[e].fault_kinds[FAULT_CUT]);
      end
    endfunction

    task report();
      int passed;
      env.flush();
      passed = checks + int'(env.stream[END_A].delivered + env.stream[END_B].delivered) +
          env.check[END_A].reads_checked + env.check[END_B].reads_checked +
          env.check[END_A].headers_checked + env.check[END_B].headers_checked;
      if (passed == 0) acf_link_log::error("nothing was checked");
      $display("delivered %0d A to B, %0d B to A; %0d and %0d headers, %0d and %0d reads checked",
               env.stream[END_A].delivered, env.stream[END_B].delivered,
               env.check[END_A].headers_checked, env.check[END_B].headers_checked,
               env.check[END_A].reads_checked, env.check[END_B].reads_checked);
      $display("tb_link: %0d passed, %0d failed", passed, acf_link_log::errors);
      if (acf_link_log::errors > 0) $error("%s: %0d errors", name, acf_link_log::errors);
    endtask
  endclass

  //--------------------------------------------------------------------
  // CRC vectors only, with the link brought up once
  //--------------------------------------------------------------------
  class test_crc extends acf_link_test;
    function new(acf_link_env env);
      super.new(env, "crc");
    endfunction

    virtual task run();
      string path;
      expect_true($value$plusargs("vectors=%s", path), "the crc test needs +vectors");
      bring_up();
      finish();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Random long run: traffic, line ready, delay and errors all drawn
  //--------------------------------------------------------------------
  class test_random extends acf_link_test;
    int flits;

    function new(acf_link_env env, string name = "random");
      super.new(env, name);
      if (!$value$plusargs("FLITS=%d", flits)) flits = 3000;
    endfunction

    virtual function longint cycle_budget();
      return 200_000 + longint'(flits) * FLIT_BEATS * 12;
    endfunction

    task random_config();
      bit short_timeout;
      short_timeout = env.rng.chance(20);
      if (short_timeout) flits = 200;
      fork
        draw_config(env, END_A, short_timeout);
        draw_config(env, END_B, short_timeout);
      join
    endtask

    virtual task run();
      env.set_round_trip(env.rng.range(5 * FLIT_BEATS, 50 * FLIT_BEATS));
      for (int e = 0; e < 2; e++) begin
        acf_link_channel ch;
        ch = env.channel[e];
        ch.ready_mode = env.rng.range(READY_ALWAYS, READY_STALLS);
        ch.ready_percent = env.rng.range(70, 100);
        ch.stall_ppm = 20_000;
        ch.stall_max = 12;
        ch.set_error_rate(env.rng.range(0, 20_000));
        ch.stray_ppm = 2_000;
        ch.burst_ppm = 300;
        ch.burst_len = env.rng.range(2, 12);
        ch.aim_mask = env.rng.range(0, 31);
        ch.aim_ppm = env.rng.range(0, 50_000);
        env.traffic[e].on_max = env.rng.range(10, 200);
        env.traffic[e].off_max = env.rng.range(10, 200);
        env.traffic[e].drop_percent = env.rng.range(0, 10);
      end
      $display("random: one-way delay %0d, ready modes %0d %0d, error ppm %0d %0d",
               env.channel[END_A].delay, env.channel[END_A].ready_mode,
               env.channel[END_B].ready_mode, env.channel[END_A].flip_ppm * 2,
               env.channel[END_B].flip_ppm * 2);
      bring_up();
      if (name == "random_config") random_config();
      for (int e = 0; e < 2; e++) begin
        int mode;
        if (name == "random_saturated") mode = TRAFFIC_SATURATED;
        else if (name == "random_bursty") mode = TRAFFIC_BURSTY;
        else mode = env.rng.chance(50) ? TRAFFIC_SATURATED : TRAFFIC_BURSTY;
        if (mode == TRAFFIC_SATURATED) env.traffic[e].drop_percent = 0;
        env.traffic[e].start(mode, flits);
      end
      while (!(env.traffic[END_A].idle() && env.traffic[END_B].idle())) begin
        env.wait_cycles(2000);
        read_counters();
      end
      for (int e = 0; e < 2; e++) env.channel[e].clear_faults();
      finish();
      print_figures();
      expect_true(env.stream[END_A].delivered == flits && env.stream[END_B].delivered == flits,
                  "not every flit delivered");
    endtask
  endclass

  // Timer and replay settings drawn per end, down to 0 (which acts as 1).
  // A replay timeout far below the round trip leaves about one flit per
  // round trip, so it is drawn only with short runs.
  task automatic draw_config(acf_link_env env, int e, bit short_timeout);
    int round_trip, replay_timeout, replay_limit, req_timeout;
    bit sel_en;
    round_trip = 2 * env.channel[e].delay + 2 * FLIT_BEATS;
    replay_timeout = short_timeout ? env.rng.range(0, 40) :
        env.rng.range(round_trip / 2, 4 * round_trip);
    env.write_reg(e, REG_REPLAY_TIMEOUT, replay_timeout);
    replay_limit = env.rng.range(0, 12);
    env.write_reg(e, REG_REPLAY_LIMIT, replay_limit);
    req_timeout = env.rng.chance(20) ? env.rng.range(0, 20) :
        env.rng.range(round_trip / 2, 4 * round_trip);
    env.write_reg(e, REG_REQ_TIMEOUT, req_timeout);
    sel_en = env.rng.chance(70);
    env.write_reg(e, REG_CTRL, sel_en);
    $display("%s: REPLAY_TIMEOUT %0d REPLAY_LIMIT %0d REQ_TIMEOUT %0d SEL_EN %0d", end_name(e),
             replay_timeout, replay_limit, req_timeout, sel_en);
  endtask

  function automatic acf_link_test create_test(string name, acf_link_env env);
    test_crc crc;
    test_random random;
    case (name)
      "crc": begin
        crc = new(env);
        return crc;
      end
      "random", "random_saturated", "random_bursty", "random_config": begin
        random = new(env, name);
        return random;
      end
      default: return null;
    endcase
  endfunction

endpackage
