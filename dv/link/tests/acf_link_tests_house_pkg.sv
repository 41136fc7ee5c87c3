// Link housekeeping tests: registers, counter clear and resets

package acf_link_tests_house_pkg;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;

  // Register values after reset
  localparam bit [31:0] PARAMS_VALUE = {
    8'($clog2(RX_FLITS)), 8'($clog2(TX_FLITS)), 8'(SEQ_W), 8'(FLIT_BEATS)
  };
  localparam bit [31:0] CTRL_RESET = 32'h0000_0001;
  localparam bit [31:0] REPLAY_TIMEOUT_RESET = 32'd1024;
  localparam bit [31:0] REPLAY_LIMIT_RESET = 32'd8;
  localparam bit [31:0] REQ_TIMEOUT_RESET = 32'd512;
  localparam bit [31:0] INIT_HOLDOFF_RESET = 32'd1024;
  localparam bit [31:0] CTRL_SEL_EN = 32'h1;
  localparam bit [31:0] CTRL_CLEAR = 32'h2;

  class acf_link_house_test extends acf_link_test;
    longint released;

    function new(acf_link_env env, string name);
      super.new(env, name);
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb, bit [31:0] field);
      bit [31:0] value;
      value = old;
      for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = wdata[8*i+:8];
      return value & field;
    endfunction

    task read_expect(int e, bit [11:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      bit slverr;
      env.apb[e].access(0, addr, '0, 4'h0, data, slverr);
      expect_true(!slverr, $sformatf(
                  "%s: %s read of 0x%03h returned pslverr", end_name(e), what, addr));
      expect_true(
          data == value, $sformatf(
          "%s: %s read of 0x%03h gave 0x%08h, expected 0x%08h", end_name(e), what, addr, data, value
          ));
    endtask

    task write_plain(int e, bit [11:0] addr, bit [31:0] value, bit [3:0] strb = 4'hF);
      bit [31:0] data;
      bit slverr;
      env.apb[e].access(1, addr, value, strb, data, slverr);
      expect_true(!slverr, $sformatf("%s: write of 0x%03h returned pslverr", end_name(e), addr));
    endtask

    // A hold-off given on the command line is written again after every
    // reset, as the base test does after the first one
    task holdoff_after_reset(bit a, bit b);
      int holdoff;
      if (!$value$plusargs("INIT_HOLDOFF=%d", holdoff)) return;
      fork
        if (a) env.write_reg(END_A, REG_INIT_HOLDOFF, holdoff);
        if (b) env.write_reg(END_B, REG_INIT_HOLDOFF, holdoff);
      join
    endtask

    task restart(bit a, bit b, int hold);
      env.reset_ends(a, b, hold);
      holdoff_after_reset(a, b);
    endtask

    // Reset of one or both ends with an APB access at end e whose setup
    // phase is `offset` cycles after the first cycle with rst_n high
    task reset_with_access(bit a, bit b, int hold, int e, int offset, bit write, bit [11:0] addr,
                           bit [31:0] wdata, output bit [31:0] rdata, output bit slverr);
      virtual acf_link_end_if v;
      int waits;
      v = env.vif[e];
      @(negedge v.clk);
      if (a) begin
        env.vif[END_A].rst_n = 0;
        env.apb[END_A].release_bus();
      end
      if (b) begin
        env.vif[END_B].rst_n = 0;
        env.apb[END_B].release_bus();
      end
      repeat (hold) @(negedge v.clk);
      env.vif[END_A].rst_n = 1;
      env.vif[END_B].rst_n = 1;
      released = env.cycle;
      repeat (offset) @(negedge v.clk);

      v.psel = 1;
      v.penable = 0;
      v.pwrite = write;
      v.paddr = addr;
      v.pwdata = wdata;
      v.pstrb = write ? 4'hF : 4'h0;
      v.pprot = 3'b000;
      @(negedge v.clk);
      v.penable = 1;
      waits = 0;
      forever begin
        @(posedge v.clk);
        if (v.pready === 1'b1 || waits > 16) break;
        waits++;
      end
      rdata  = v.prdata;
      slverr = (v.pslverr === 1'b1);
      @(negedge v.clk);
      env.apb[e].release_bus();
      expect_true(
          waits == 1, $sformatf(
          "%s: access %0d cycles after reset took %0d wait states", end_name(e), offset, waits));
      expect_true(!slverr, $sformatf(
                  "%s: access %0d cycles after reset returned pslverr", end_name(e), offset));
      holdoff_after_reset(a, b);
    endtask

    task wait_for(ref logic signal, input int budget, output int waited);
      waited = 0;
      while (signal !== 1'b1 && waited < budget) begin
        @(negedge env.vif[END_A].clk);
        waited++;
      end
    endtask

    // After every reset the first line beat and the first delivered
    // transfer of an end must each start a flit
    int cut_in_flit;

    task watch_restarts(int e);
      virtual acf_link_end_if v;
      bit fresh_tx, fresh_out, in_reset;
      int tx_beat, out_transfer;
      v = env.vif[e];
      fresh_tx = 0;
      fresh_out = 0;
      in_reset = 0;
      tx_beat = 0;
      out_transfer = 0;
      forever begin
        @(posedge v.clk);
        if (v.rst_n !== 1'b1) begin
          if (!in_reset && (tx_beat != 0 || out_transfer != 0)) cut_in_flit++;
          in_reset = 1;
          fresh_tx = 1;
          fresh_out = 1;
          tx_beat = 0;
          out_transfer = 0;
          continue;
        end
        in_reset = 0;
        if (v.line_tx_valid === 1'b1 && v.line_tx_ready === 1'b1) begin
          if (fresh_tx)
            expect_true(v.line_tx_sof === 1'b1, $sformatf(
                        "%s: first line beat after reset is not a flit start", end_name(e)));
          fresh_tx = 0;
          tx_beat  = (tx_beat + 1) % FLIT_BEATS;
        end
        if (v.rx_out_valid === 1'b1) begin
          if (fresh_out)
            expect_true(v.rx_out_sof === 1'b1, $sformatf(
                        "%s: first delivered transfer after reset is not a flit start", end_name(e)
                        ));
          fresh_out = 0;
          out_transfer = (out_transfer + 1) % (FLIT_BEATS / 2);
        end
      end
    endtask

    // Counter read with its value checked here as well as by the model
    task read_zero(int e, int id, string when);
      longint value;
      env.read_counter(e, id, value);
      expect_true(value == 0, $sformatf(
                  "%s: %s reads %0d %s", end_name(e), COUNTER_NAMES[id], value, when));
    endtask

    task read_nonzero(int e, int id, string when);
      longint value;
      env.read_counter(e, id, value);
      expect_true(value > 0, $sformatf("%s: %s reads 0 %s", end_name(e), COUNTER_NAMES[id], when));
    endtask

    // STATUS, and retrain_req as the OR of its three causes
    task read_status_port(int e, bit [31:0] value, string what);
      read_expect(e, REG_STATUS, value, what);
      env.wait_cycles(2);
      expect_true(env.vif[e].retrain_req === |(value & ~STATUS_LINK_UP), $sformatf(
                  "%s: retrain_req %b with STATUS 0x%08h (%s)",
                  end_name(
                      e
                  ),
                  env.vif[e].retrain_req,
                  value,
                  what
                  ));
    endtask

    task wait_retrain(int e, int budget);
      int waited;
      waited = 0;
      while (env.vif[e].retrain_req !== 1'b1 && waited < budget) begin
        @(negedge env.vif[END_A].clk);
        waited++;
      end
      expect_true(env.vif[e].retrain_req === 1'b1, $sformatf(
                  "%s: retrain_req not raised within %0d cycles", end_name(e), budget));
    endtask

    // After a reset of end x alone, with clean lines that are always ready,
    // retrain_req must rise at the peer on x's first INIT and at x on the
    // first flit after its hold-off. Both are counted from the first cycle
    // with x's rst_n high, in the checker's cycles, and d is the line delay
    // from x's line_tx to the peer's line_rx in the same cycles.
    task check_detection(int x, string what);
      int y, d, holdoff;
      longint ends, rise_peer, rise_own, bound_peer, bound_own;
      y = 1 - x;
      env.wait_cycles(PROCESS_LAG + 8);
      ends = env.check[x].rx.reset_end;
      d = env.channel[x].delay + 1;
      holdoff = env.check[x].init_holdoff;
      rise_peer = env.check[y].retrain_rose_at - ends;
      rise_own = env.check[x].retrain_rose_at - ends;
      bound_peer = d + FLIT_BEATS + 14;
      bound_own = holdoff + FLIT_BEATS + 7;
      $display("%s: %s reset alone, %s raised retrain_req after %0d cycles (bound %0d)", name,
               end_name(x), end_name(y), rise_peer, bound_peer);
      $display("%s: %s raised retrain_req after %0d cycles (hold-off %0d, bound %0d)", name,
               end_name(x), rise_own, holdoff, bound_own);
      expect_true(env.check[y].retrain_rose_at >= ends && rise_peer <= bound_peer, $sformatf(
                  "%s: %s retrain_req %0d cycles after %s's reset, bound %0d",
                  what,
                  end_name(
                      y
                  ),
                  rise_peer,
                  end_name(
                      x
                  ),
                  bound_peer
                  ));
      expect_true(rise_own >= holdoff && rise_own <= bound_own, $sformatf(
                  "%s: %s retrain_req %0d cycles after its reset, expected %0d to %0d",
                  what,
                  end_name(
                      x
                  ),
                  rise_own,
                  holdoff,
                  bound_own
                  ));
    endtask
  endclass

  //--------------------------------------------------------------------
  // Every register with wait states, under traffic: reset values, access
  // rules, byte strobes, aliases and pslverr on unmapped addresses
  //--------------------------------------------------------------------
  class test_house_regs extends acf_link_house_test;
    function new(acf_link_env env);
      super.new(env, "house_regs");
    endfunction

    task check_rw(int e, bit [11:0] addr, bit [31:0] field, bit [31:0] reset_value);
      bit [31:0] value;
      value = reset_value;
      read_expect(e, addr, value, "reset value");

      write_plain(e, addr, 32'hFFFF_FFFF);
      value = merge(value, 32'hFFFF_FFFF, 4'hF, field);
      read_expect(e, addr, value, "all ones");

      for (int strb = 0; strb < 16; strb++) begin
        bit [31:0] wdata;
        wdata = env.rng.next();
        if (addr == REG_REPLAY_LIMIT && wdata[7:0] == 0) wdata[7:0] = 8'h5A;
        if (addr != REG_REPLAY_LIMIT && wdata[15:0] < 16'h0100) wdata[15:8] = 8'hA5;
        write_plain(e, addr, wdata, 4'(strb));
        value = merge(value, wdata, 4'(strb), field);
        read_expect(e, addr, value, $sformatf("pstrb %04b", strb));
      end

      // Address bits 1:0 are ignored
      for (int low = 1; low < 4; low++) read_expect(e, addr | 12'(low), value, "alias");
      write_plain(e, addr | 12'h3, reset_value);
      read_expect(e, addr, reset_value, "alias write");
    endtask

    task check_unmapped(int e, bit [11:0] addr);
      bit [31:0] data;
      bit slverr;
      env.apb[e].access(0, addr, '0, 4'h0, data, slverr);
      expect_true(slverr && data == 0, $sformatf(
                  "%s: unmapped read of 0x%03h gave pslverr %0b data 0x%08h",
                  end_name(
                      e
                  ),
                  addr,
                  slverr,
                  data
                  ));
      env.apb[e].access(1, addr, 32'hFFFF_FFFF, 4'hF, data, slverr);
      expect_true(slverr, $sformatf(
                  "%s: unmapped write of 0x%03h gave no pslverr", end_name(e), addr));
    endtask

    virtual task run();
      bit [11:0] unmapped[$] = '{
          12'h020,
          12'h024,
          12'h03C,
          12'h0C0,
          12'h0C4,
          12'h0C8,
          12'h0FC,
          12'h100,
          12'h400,
          12'h7FC,
          12'h800,
          12'hFFC,
          12'h0C3
      };
      // The base test may have written a hold-off after the first reset
      int unsigned holdoff;
      if (!$value$plusargs("INIT_HOLDOFF=%d", holdoff)) holdoff = INIT_HOLDOFF_RESET;

      bring_up();
      traffic_both(TRAFFIC_BURSTY);

      for (int e = 0; e < 2; e++) begin
        bit [31:0] data;
        env.apb[e].max_idle = (e == END_A) ? 0 : 6;

        // Read-only registers
        read_expect(e, REG_ID, ID_VALUE, "ID");
        read_expect(e, REG_PARAMS, PARAMS_VALUE, "PARAMS");
        read_expect(e, REG_STATUS, STATUS_LINK_UP, "STATUS");
        write_plain(e, REG_ID, 32'h0);
        write_plain(e, REG_PARAMS, 32'h0);
        write_plain(e, REG_STATUS, 32'hFFFF_FFFE);
        read_expect(e, REG_ID, ID_VALUE, "ID after write");
        read_expect(e, REG_PARAMS, PARAMS_VALUE, "PARAMS after write");
        read_expect(e, REG_STATUS, STATUS_LINK_UP, "STATUS after LINK_UP write");

        // The three retrain causes are write-one-to-clear and clear already
        write_plain(e, REG_STATUS, STATUS_RETRAIN);
        read_expect(e, REG_STATUS, STATUS_LINK_UP, "STATUS after RETRAIN clear");
        write_plain(e, REG_STATUS, STATUS_PEER_RESTART | STATUS_NO_INIT);
        read_expect(e, REG_STATUS, STATUS_LINK_UP, "STATUS after cause clear");

        // CTRL: SEL_EN, and CLEAR reading zero
        read_expect(e, REG_CTRL, CTRL_RESET, "CTRL reset value");
        write_plain(e, REG_CTRL, 32'h0, 4'h0);
        read_expect(e, REG_CTRL, CTRL_RESET, "CTRL after empty strobe");
        write_plain(e, REG_CTRL, 32'hFFFF_FF00, 4'hE);
        read_expect(e, REG_CTRL, CTRL_RESET, "CTRL after upper bytes");
        write_plain(e, REG_CTRL, 32'h0, 4'h1);
        read_expect(e, REG_CTRL, 32'h0, "CTRL SEL_EN cleared");
        write_plain(e, REG_CTRL, CTRL_SEL_EN, 4'h1);
        read_expect(e, REG_CTRL, CTRL_SEL_EN, "CTRL SEL_EN set");

        // Timers
        check_rw(e, REG_REPLAY_TIMEOUT, 32'h0000_FFFF, REPLAY_TIMEOUT_RESET);
        check_rw(e, REG_REPLAY_LIMIT, 32'h0000_00FF, REPLAY_LIMIT_RESET);
        check_rw(e, REG_REQ_TIMEOUT, 32'h0000_FFFF, REQ_TIMEOUT_RESET);
        check_rw(e, REG_INIT_HOLDOFF, 32'h0000_FFFF, holdoff);

        // Counters are read-only, high words read zero this early
        for (int id = 0; id < NUM_COUNTERS; id++) begin
          longint count_before, count_after;
          env.read_counter(e, id, count_before);
          write_plain(e, REG_COUNTERS + 12'(8 * id), 32'h0);
          write_plain(e, REG_COUNTERS + 12'(8 * id + 4), 32'hFFFF_FFFF);
          env.read_counter(e, id, count_after);
          expect_true(count_after >= count_before && count_after < 64'h1_0000_0000, $sformatf(
                      "%s: %s went from %0d to %0d over writes",
                      end_name(
                          e
                      ),
                      COUNTER_NAMES[id],
                      count_before,
                      count_after
                      ));
        end

        // Unmapped addresses, then nothing changed
        foreach (unmapped[i]) check_unmapped(e, unmapped[i]);
        read_expect(e, REG_ID, ID_VALUE, "ID after unmapped writes");
        read_expect(e, REG_CTRL, CTRL_SEL_EN, "CTRL after unmapped writes");
        read_expect(e, REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET,
                    "REPLAY_TIMEOUT after unmapped writes");
        read_expect(e, REG_REPLAY_LIMIT, REPLAY_LIMIT_RESET, "REPLAY_LIMIT after unmapped writes");
        read_expect(e, REG_REQ_TIMEOUT, REQ_TIMEOUT_RESET, "REQ_TIMEOUT after unmapped writes");
        read_expect(e, REG_INIT_HOLDOFF, holdoff, "INIT_HOLDOFF after unmapped writes");
        read_expect(e, REG_STATUS, STATUS_LINK_UP, "STATUS after unmapped writes");
      end

      // Both ends at once
      fork
        read_expect(END_A, REG_ID, ID_VALUE, "ID, both ends");
        read_expect(END_B, REG_ID, ID_VALUE, "ID, both ends");
      join
      finish();
    endtask
  endclass

  //--------------------------------------------------------------------
  // An access in the first cycle after reset, and one cycle later, after
  // resets of both ends and of one end
  //--------------------------------------------------------------------
  class test_house_first_access extends acf_link_house_test;
    function new(acf_link_env env);
      super.new(env, "house_first_access");
    endfunction

    virtual task run();
      bit [31:0] data;
      bit slverr;
      env.set_round_trip(120);
      bring_up();
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(600);

      // Read of ID in the first cycle, both ends reset
      reset_with_access(1, 1, 4, END_A, 0, 0, REG_ID, '0, data, slverr);
      expect_true(data == ID_VALUE, $sformatf("ID read at reset end gave 0x%08h", data));
      bring_up();
      env.wait_cycles(400);

      // Write one cycle later, then read back
      reset_with_access(1, 1, 2, END_B, 1, 1, REG_REPLAY_TIMEOUT, 32'd700, data, slverr);
      read_expect(END_B, REG_REPLAY_TIMEOUT, 32'd700, "REPLAY_TIMEOUT written at reset end");
      bring_up();
      env.wait_cycles(400);

      // Write in the first cycle
      reset_with_access(1, 1, 1, END_A, 0, 1, REG_REQ_TIMEOUT, 32'd300, data, slverr);
      read_expect(END_A, REG_REQ_TIMEOUT, 32'd300, "REQ_TIMEOUT written at reset end");
      bring_up();
      env.wait_cycles(400);

      // Counter read in the first cycle: nothing can have been sent yet
      reset_with_access(1, 1, 3, END_B, 0, 0, REG_COUNTERS + 12'(8 * TX_PAYLOAD), '0, data, slverr);
      expect_true(data == 0, $sformatf("TX_PAYLOAD read at reset end gave %0d", data));
      bring_up();
      env.wait_cycles(400);

      // One end alone: STATUS shows it down, the peer stays up
      reset_with_access(1, 0, 4, END_A, 0, 0, REG_STATUS, '0, data, slverr);
      expect_true(data == 0, $sformatf("A STATUS read at its reset end gave 0x%08h", data));
      env.wait_cycles(300);
      expect_true(env.vif[END_B].link_up === 1'b1, "B dropped link_up after A alone was reset");
      reset_with_access(0, 1, 4, END_B, 1, 0, REG_ID, '0, data, slverr);
      expect_true(data == ID_VALUE, $sformatf("B ID read after its reset gave 0x%08h", data));

      // Both ends again, then normal traffic
      restart(1, 1, 4);
      bring_up();
      traffic_both(TRAFFIC_BURSTY, 200);
      finish();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Counter clear under traffic with faults on the line
  //--------------------------------------------------------------------
  class test_house_clear extends acf_link_house_test;
    function new(acf_link_env env);
      super.new(env, "house_clear");
    endfunction

    virtual function longint cycle_budget();
      return 600_000;
    endfunction

    virtual task run();
      env.set_round_trip(200);
      for (int e = 0; e < 2; e++) begin
        env.channel[e].set_error_rate(8_000);
        env.channel[e].stray_ppm = 2_000;
      end
      bring_up();
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(2000);

      for (int round = 0; round < 8; round++) begin
        int e;
        longint count_before, count_after, nops, start, bound;
        e = round % 2;
        env.wait_cycles(env.rng.range(100, 1500));
        env.read_counter(e, TX_PAYLOAD, count_before);

        // A clear must bring the sent count down to what one slot per
        // FLIT_BEATS cycles allows since the write
        start = env.cycle;
        if (round == 5) env.set_both(REG_CTRL, CTRL_SEL_EN | CTRL_CLEAR);
        else write_plain(e, REG_CTRL, CTRL_SEL_EN | CTRL_CLEAR, 4'h1);
        env.read_counter(e, TX_PAYLOAD, count_after);
        env.read_counter(e, TX_NOPS, nops);
        bound = (env.cycle - start + COUNT_DELAY) / FLIT_BEATS + 1;
        expect_true(count_before > bound, $sformatf(
                    "round %0d: only %0d flits sent before the clear", round, count_before));
        expect_true(count_after + nops <= bound, $sformatf(
                    "round %0d: %0d flits counted within %0d slots of the clear",
                    round,
                    count_after + nops,
                    bound
                    ));
        read_expect(e, REG_CTRL, CTRL_SEL_EN, "CTRL after clear");

        // Every counter against the model, after the clear
        env.read_all_counters(e);

        // A CLEAR bit without its byte strobe clears nothing
        if (round == 3) begin
          longint first, second;
          env.read_counter(e, TX_NOPS, first);
          write_plain(e, REG_CTRL, CTRL_CLEAR, 4'hE);
          env.read_counter(e, TX_NOPS, second);
          expect_true(second >= first, $sformatf(
                      "TX_NOPS fell from %0d to %0d without a clear", first, second));
        end
      end

      // Clear with selective replay off, then on again
      write_plain(END_A, REG_CTRL, CTRL_CLEAR, 4'h1);
      read_expect(END_A, REG_CTRL, 32'h0, "CTRL after clear with SEL_EN off");
      env.wait_cycles(3000);
      env.read_all_counters(END_A);
      write_plain(END_A, REG_CTRL, CTRL_SEL_EN, 4'h1);

      for (int e = 0; e < 2; e++) env.channel[e].clear_faults();
      finish();
      print_figures();
    endtask
  endclass

  //--------------------------------------------------------------------
  // Reset of both ends with a full line both ways
  //--------------------------------------------------------------------
  class test_house_reset_both extends acf_link_house_test;
    function new(acf_link_env env);
      super.new(env, "house_reset_both");
    endfunction

    virtual function longint cycle_budget();
      return 800_000;
    endfunction

    virtual task run();
      longint offered_at[2], delivered_at[2];
      int hold, waited;
      env.set_round_trip(400);
      cut_in_flit = 0;
      fork
        watch_restarts(END_A);
        watch_restarts(END_B);
      join_none
      bring_up();

      for (int round = 0; round < 4; round++) begin
        if (round == 2) begin
          env.channel[END_A].set_error_rate(5_000);
          env.channel[END_B].set_error_rate(5_000);
        end
        traffic_both(TRAFFIC_SATURATED);
        env.wait_cycles(env.rng.range(1500, 3000) + env.rng.range(0, FLIT_BEATS - 1));

        // The last round holds reset long enough that every record before
        // it has been checked, so the counts can be split at the reset
        hold = (round == 3) ? PROCESS_LAG + 8 : env.rng.range(1, 12);
        if (round == 3) begin
          fork
            restart(1, 1, hold);
            begin
              env.wait_cycles(PROCESS_LAG + 4);
              for (int e = 0; e < 2; e++) begin
                offered_at[e]   = env.stream[e].offered;
                delivered_at[e] = env.stream[e].delivered;
              end
            end
          join
        end else restart(1, 1, hold);
        expect_true(env.vif[END_A].link_up !== 1'b1 && env.vif[END_B].link_up !== 1'b1, $sformatf(
                    "round %0d: link_up high right after reset", round));

        // The peer's INITs are a full line away, so nothing but INITs and
        // old flits can be counted before these reads end
        fork
          foreach (zero_after_reset[i]) read_zero(END_A, zero_after_reset[i], "after reset");
          foreach (zero_after_reset[i]) read_zero(END_B, zero_after_reset[i], "after reset");
        join
        expect_true(env.vif[END_A].link_up !== 1'b1 && env.vif[END_B].link_up !== 1'b1, $sformatf(
                    "round %0d: link came up while the old line drained", round));
        for (int e = 0; e < 2; e++) env.read_all_counters(e);
        bring_up();
      end

      for (int e = 0; e < 2; e++) env.channel[e].clear_faults();
      traffic_both(TRAFFIC_BURSTY, 400);
      finish();
      $display("reset_both: %0d of 8 end resets cut a flit on line_tx or rx_out", cut_in_flit);
      for (int e = 0; e < 2; e++) begin
        expect_true(
            env.stream[e].delivered - delivered_at[e] == env.stream[e].offered - offered_at[e],
            $sformatf(
            "%s: %0d flits offered after the reset, %0d delivered",
            end_name(
                e
            ),
            env.stream[e].offered - offered_at[e],
            env.stream[e].delivered - delivered_at[e]
            ));
        expect_true(env.stream[e].offered - offered_at[e] >= 400, $sformatf(
                    "%s: only %0d flits offered after the reset",
                    end_name(
                        e
                    ),
                    env.stream[e].offered - offered_at[e]
                    ));
      end
      print_figures();
    endtask

    int zero_after_reset[$] = '{
        TX_PAYLOAD,
        TX_REPLAYS,
        RX_DELIVERED,
        RX_DUPS,
        REQ_SEL,
        REQ_GBN,
        REQ_DROPS,
        EXPIRIES,
        ACK_ERRS,
        STRAY_BEATS,
        RX_DISCARDS,
        PEER_RESTARTS,
        NO_INIT
    };
  endclass

  //--------------------------------------------------------------------
  // One end reset alone, with an access in its first cycle after reset:
  // both ends raise retrain at once with their own cause, the cause bits
  // clear by writing one once the line is quiet, and the replay limit
  // still raises RETRAIN at the end that holds flits
  //--------------------------------------------------------------------
  class test_house_reset_one extends acf_link_house_test;
    function new(acf_link_env env);
      super.new(env, "house_reset_one");
    endfunction

    virtual function longint cycle_budget();
      return 600_000;
    endfunction

    // Faults on a line apply to flits sent from now on, so the ones already
    // on it have to arrive first
    task silence(int e);
      env.channel[e].all_bad = 1;
      env.wait_cycles(env.channel[e].delay + 4 * FLIT_BEATS);
    endtask

    virtual task run();
      localparam int TIMEOUT = 1000;
      localparam int LIMIT = 3;
      bit [31:0] data;
      bit slverr;
      longint value, later;
      int b_down, a_up;

      env.set_round_trip(200);
      bring_up();
      env.set_both(REG_REPLAY_TIMEOUT, TIMEOUT);
      env.set_both(REG_REPLAY_LIMIT, LIMIT);
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(2000);

      // Reset A alone, with a STATUS read in its first cycle after reset
      reset_with_access(1, 0, 5, END_A, 0, 0, REG_STATUS, '0, data, slverr);
      expect_true(data == 0, $sformatf("A STATUS read at reset end gave 0x%08h", data));

      // B on A's first INIT
      wait_retrain(END_B, 400);
      read_status_port(END_B, STATUS_LINK_UP | STATUS_PEER_RESTART, "B after A's INIT");
      read_nonzero(END_B, PEER_RESTARTS, "after A's INIT");
      read_zero(END_B, NO_INIT, "at the end that stayed up");

      // PEER_RESTART clears only with its own bit and byte strobe, and A's
      // next INIT sets it again
      write_plain(END_B, REG_STATUS, 32'h0);
      read_expect(END_B, REG_STATUS, STATUS_LINK_UP | STATUS_PEER_RESTART, "B after writing 0");
      write_plain(END_B, REG_STATUS, STATUS_PEER_RESTART, 4'h0);
      read_expect(END_B, REG_STATUS, STATUS_LINK_UP | STATUS_PEER_RESTART, "B after no strobe");
      write_plain(END_B, REG_STATUS, STATUS_RETRAIN | STATUS_NO_INIT);
      read_expect(END_B, REG_STATUS, STATUS_LINK_UP | STATUS_PEER_RESTART,
                  "B after clearing the other causes");
      write_plain(END_B, REG_STATUS, STATUS_PEER_RESTART);
      env.wait_cycles(3 * FLIT_BEATS);
      read_status_port(END_B, STATUS_LINK_UP | STATUS_PEER_RESTART, "B after a clear under INITs");
      silence(END_A);
      write_plain(END_B, REG_STATUS, STATUS_PEER_RESTART);
      read_status_port(END_B, STATUS_LINK_UP, "B after a clear with A's line silent");
      expect_true(env.vif[END_B].link_up === 1'b1, "B dropped link_up after A alone was reset");

      // A on the first flit from B after its hold-off
      b_down = 0;
      a_up   = 0;
      for (int waited = 0; waited < INIT_HOLDOFF_RESET + 200; waited++) begin
        if (env.vif[END_A].retrain_req === 1'b1) break;
        @(negedge env.vif[END_A].clk);
        if (env.vif[END_B].link_up !== 1'b1) b_down++;
        if (env.vif[END_A].link_up === 1'b1) a_up++;
      end
      expect_true(env.vif[END_A].retrain_req === 1'b1, "A raised no retrain request");
      expect_true(b_down == 0, $sformatf("B link_up low for %0d cycles after A's reset", b_down));
      expect_true(a_up == 0, $sformatf("A came up %0d cycles without the peer's INIT", a_up));
      read_status_port(END_A, STATUS_NO_INIT, "A after B's flit");
      read_nonzero(END_A, NO_INIT, "after B's flits");
      read_zero(END_A, PEER_RESTARTS, "at the end that was reset");
      read_zero(END_A, RX_DELIVERED, "while A is down");
      silence(END_B);
      write_plain(END_A, REG_STATUS, STATUS_NO_INIT);
      read_status_port(END_A, 32'h0, "A after a clear with B's line silent");

      // B holds flits that A will never acknowledge, so it keeps replaying
      // and its replay limit raises RETRAIN
      wait_retrain(END_B, (LIMIT + 2) * TIMEOUT);
      read_status_port(END_B, STATUS_LINK_UP | STATUS_RETRAIN, "B at its replay limit");
      env.read_counter(END_B, EXPIRIES, value);
      expect_true(value >= LIMIT, $sformatf("B EXPIRIES %0d at retrain", value));
      env.read_counter(END_B, TX_REPLAYS, value);
      env.wait_cycles(2 * TIMEOUT);
      env.read_counter(END_B, TX_REPLAYS, later);
      expect_true(later > value, "B stopped replaying after retrain");

      // RETRAIN is write-one-to-clear. A long timeout keeps a later expiry
      // away from the clear.
      write_plain(END_B, REG_REPLAY_TIMEOUT, 32'hFFFF);
      write_plain(END_B, REG_STATUS, STATUS_RETRAIN, 4'h0);
      read_expect(END_B, REG_STATUS, STATUS_LINK_UP | STATUS_RETRAIN, "B after no strobe");
      write_plain(END_B, REG_STATUS, STATUS_RETRAIN);
      read_status_port(END_B, STATUS_LINK_UP, "B after the RETRAIN clear");
      env.wait_cycles(500);
      expect_true(env.vif[END_B].retrain_req === 1'b0, "retrain_req rose again without a cause");

      // The integrator resets both ends
      for (int e = 0; e < 2; e++) env.channel[e].clear_faults();
      restart(1, 1, 4);
      bring_up();
      read_status_port(END_A, STATUS_LINK_UP, "A after both reset");
      read_status_port(END_B, STATUS_LINK_UP, "B after both reset");
      read_expect(END_B, REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, "B REPLAY_TIMEOUT after reset");
      traffic_both(TRAFFIC_BURSTY, 300);
      finish();
      print_figures();
    endtask
  endclass

  function automatic acf_link_test create_house_test(string name, acf_link_env env);
    test_house_regs regs;
    test_house_first_access first_access;
    test_house_clear clear;
    test_house_reset_both reset_both;
    test_house_reset_one reset_one;
    case (name)
      "house_regs": begin
        regs = new(env);
        return regs;
      end
      "house_first_access": begin
        first_access = new(env);
        return first_access;
      end
      "house_clear": begin
        clear = new(env);
        return clear;
      end
      "house_reset_both": begin
        reset_both = new(env);
        return reset_both;
      end
      "house_reset_one": begin
        reset_one = new(env);
        return reset_one;
      end
      default: return null;
    endcase
  endfunction

endpackage
