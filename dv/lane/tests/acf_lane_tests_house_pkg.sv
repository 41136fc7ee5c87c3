// Lane housekeeping tests: registers, counters, causes and resets

// The configuration package, found through the testbench include path; a
// file list may also name it
`include "../tests/acf_lane_tests_config_pkg.sv"

package acf_lane_tests_house_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;
  import acf_lane_tests_pkg::*;
  import acf_lane_tests_config_pkg::*;

  //--------------------------------------------------------------------
  // Register map: name, offset, access, reset value, stored bits
  //--------------------------------------------------------------------
  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int ACC_RW1C = 2;
  localparam int ACC_PHY = 3;
  localparam int ACC_HIGH = 4;

  localparam bit [31:0] HOUSE_PARAMS = {
    3'd0,
    5'(FIFO_DEPTH),
    3'd0,
    5'($clog2(AM_PERIOD)),
    4'(SKEW_WORDS),
    4'(SPARE_LANES),
    8'(PHYS_LANES)
  };

  class house_reg;
    string name;
    bit [11:0] offset;
    int access;
    bit [31:0] reset_value;
    bit [31:0] stored;

    function new(string name, bit [11:0] offset, int access, bit [31:0] reset_value,
                 bit [31:0] stored);
      this.name = name;
      this.offset = offset;
      this.access = access;
      this.reset_value = reset_value;
      this.stored = stored;
    endfunction
  endclass

  // Name, offset, access, reset value and the bits a write stores. LANE_SEL
  // has no stated reset value; we take zero, as for every other control
  // field. NO_FRAMING counts from reset and is judged apart.
  function automatic void house_register_map(ref house_reg map[$]);
    house_reg r;
    map.delete();
    r = new("ID", 12'h000, ACC_RO, 32'hACF2_0001, 0);
    map.push_back(r);
    r = new("PARAMS", 12'h004, ACC_RO, HOUSE_PARAMS, 0);
    map.push_back(r);
    r = new("CTRL", 12'h008, ACC_RW, 0, 32'h1);
    map.push_back(r);
    r = new("STATUS", 12'h00C, ACC_RO, 0, 0);
    map.push_back(r);
    r = new("CAUSE", 12'h010, ACC_RW1C, 0, 32'h3F);
    map.push_back(r);
    r = new("IRQ_EN", 12'h014, ACC_RW, 0, 32'h3F);
    map.push_back(r);
    r = new("REPAIR", 12'h018, ACC_RW, 0, house_repair_mask());
    map.push_back(r);
    r = new("THRESH", 12'h01C, ACC_RW, 32'h0000_0203, 32'h0000_0707);
    map.push_back(r);
    r = new("ERASE", 12'h020, ACC_RW, 0, 32'hFFFF_FFFF);
    map.push_back(r);
    r = new("LANE_SEL", 12'h024, ACC_RW, 0, 32'h3F);
    map.push_back(r);
    r = new("LANE_STATE", 12'h028, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("LANE_PRBS_ERRS", 12'h02C, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("LANE_BAD_MARKERS", 12'h030, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("LANE_LOSSES", 12'h034, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("BEATS", 12'h040, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("BEATS_HIGH", 12'h044, ACC_HIGH, 0, 0);
    map.push_back(r);
    r = new("ERASED", 12'h048, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("ERASED_HIGH", 12'h04C, ACC_HIGH, 0, 0);
    map.push_back(r);
    r = new("UNDECODABLE", 12'h050, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("UNDECODABLE_HIGH", 12'h054, ACC_HIGH, 0, 0);
    map.push_back(r);
    r = new("NO_FRAMING", 12'h058, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("NO_FRAMING_HIGH", 12'h05C, ACC_HIGH, 0, 0);
    map.push_back(r);
    r = new("OVERFLOWS", 12'h060, ACC_PHY, 0, 0);
    map.push_back(r);
    r = new("OVERFLOWS_HIGH", 12'h064, ACC_HIGH, 0, 0);
    map.push_back(r);
  endfunction

  function automatic bit house_mapped(bit [11:0] addr);
    house_reg map[$];
    house_register_map(map);
    foreach (map[i]) if (map[i].offset == {addr[11:2], 2'b00}) return 1;
    return 0;
  endfunction

  //--------------------------------------------------------------------
  // Steps the register, counter and cause tests share
  //--------------------------------------------------------------------
  class house_common extends house_test;
    house_reg map[$];
    bit [31:0] shadow[2][bit [11:0]];

    function new(acf_lane_env env, string name);
      super.new(env, name);
      house_register_map(map);
    endfunction

    // 48-bit receive counter, low word then high word
    task read_count(int e, bit [11:0] addr, output longint value);
      bit [31:0] low, high;
      read_phy(e, addr, low);
      read_reg(e, addr + 12'h4, high);
      check(high[31:16] == 0, $sformatf(
            "%s: high word of 0x%03h has bits above 47 set: 0x%08h", end_name(e), addr, high));
      value = {high[15:0], low};
    endtask

    task expect_count(int e, bit [11:0] addr, longint value, string what);
      longint seen;
      read_count(e, addr, seen);
      check(seen == value, $sformatf(
            "%s: %s reads %0d, expected %0d", end_name(e), what, seen, value));
    endtask

    task expect_lane(int e, int lane, bit [11:0] addr, bit [31:0] value, string what);
      bit [31:0] seen;
      read_lane_reg(e, lane, addr, seen);
      check(seen == value, $sformatf(
            "%s: lane %0d %s reads %0d, expected %0d", end_name(e), lane, what, seen, value));
    endtask

    task clear_counters(int e);
      bit [31:0] ctrl;
      read_reg(e, REG_CTRL, ctrl);
      write_reg(e, REG_CTRL, ctrl | CTRL_CLEAR);
      env.wait_cycles(e, 24);
    endtask

    // Poll CAUSE until a bit is set; returns the cycles waited or -1
    task wait_cause(int e, bit [31:0] bits, int budget, output int waited, output bit [31:0] cause);
      int start;
      start  = int'(watch[e].cyc);
      waited = -1;
      forever begin
        read_reg(e, REG_CAUSE, cause);
        if ((cause & bits) == bits) begin
          waited = int'(watch[e].cyc) - start;
          break;
        end
        if (int'(watch[e].cyc) - start > budget) break;
        env.wait_cycles(e, 8);
      end
      check(
          waited >= 0, $sformatf(
          "%s: CAUSE 0x%02h never showed 0x%02h within %0d cycles", end_name(e), cause, bits, budget
          ));
    endtask

    // irq against CAUSE and every kind of IRQ_EN value, then clearing
    // the cause bit by bit with write-one-to-clear
    task irq_and_clear(int e, bit [31:0] cause, bit [31:0] main);
      bit [31:0] enables[$];
      bit [31:0] now;
      enables = '{0, main, 32'h3F & ~main, 32'h3F, 32'(env.rng.range(0, 63)), main};
      foreach (enables[i]) begin
        write_reg(e, REG_IRQ_EN, enables[i]);
        env.wait_cycles(e, 2);
        check(env.vif[e].irq === |(cause & enables[i]), $sformatf(
              "%s: irq %b with CAUSE 0x%02h and IRQ_EN 0x%02h",
              end_name(
                  e
              ),
              env.vif[e].irq,
              cause,
              enables[i]
              ));
      end
      expect_reg(e, REG_CAUSE, cause, '1, "CAUSE after the IRQ_EN writes");

      // Writes that must not clear
      write_reg(e, REG_CAUSE, 0);
      write_reg(e, REG_CAUSE, 32'h3F, 4'h0);
      write_reg(e, REG_CAUSE, 32'hFFFF_FFC0);
      write_reg(e, REG_CAUSE, 32'h0000_003F, 4'b1110);
      expect_reg(e, REG_CAUSE, cause, '1, "CAUSE after writes of zero or masked bytes");

      // One bit at a time
      now = cause;
      for (int i = 0; i < 6; i++) begin
        if (!now[i]) continue;
        write_reg(e, REG_CAUSE, 32'h1 << i);
        now[i] = 0;
        expect_reg(e, REG_CAUSE, now, '1, $sformatf("CAUSE after clearing bit %0d", i));
        env.wait_cycles(e, 2);
        check(env.vif[e].irq === |(now & main), $sformatf(
              "%s: irq %b after clearing bit %0d", end_name(e), env.vif[e].irq, i));
      end
      write_reg(e, REG_IRQ_EN, 0);
    endtask

    // Distinct bits of a 10-bit word
    function void pick_bits(int count, ref int bits[$], input int width = LANE_W);
      bits.delete();
      while (bits.size() < count) begin
        int b;
        bit dup;
        b   = env.rng.range(0, width - 1);
        dup = 0;
        foreach (bits[i]) if (bits[i] == b) dup = 1;
        if (!dup) bits.push_back(b);
      end
    endfunction

    // One bit of a lane's far word, never the same bit twice
    bit flipped[longint];

    function void flip_once(int d, int lane, longint t, int b);
      longint key;
      key = (t * 64 + lane) * 16 + b;
      if (flipped.exists(key)) begin
        check(0, "test drew one bit twice");
        return;
      end
      flipped[key] = 1;
      env.channel[d].flip_tx(lane, t, b);
    endfunction

    // Invert n bits of a 20-bit marker field (0 sync, 2 label) of one lane
    function void spoil_marker(int d, int lane, longint beat0, int field, int count);
      int bits[$];
      pick_bits(count, bits, 2 * LANE_W);
      foreach (bits[i])
      env.channel[d].flip_tx(lane, beat0 + field + bits[i] / LANE_W, bits[i] % LANE_W);
    endfunction
  endclass

  //--------------------------------------------------------------------
  // lane_regs
  //--------------------------------------------------------------------
  class test_regs extends house_common;
    function new(acf_lane_env env);
      super.new(env, "lane_regs");
    endfunction

    // Every register of end e just after its reset, with the far end
    // held in reset so that nothing locks meanwhile
    task reset_values(int e);
      longint released;
      fork
        env.reset_block(e, 8);
        env.reset_block(1 - e, 600);
      join_none
      wait (env.vif[e].rst_n === 1'b0);
      @(posedge env.vif[e].rst_n);
      released = watch[e].cyc;
      env.wait_cycles(e, 6);

      foreach (map[i]) begin
        house_apb_t a;
        if (map[i].name == "LANE_SEL") continue;
        access (e, 0, map[i].offset, 0, 0, a);
        if (map[i].access == ACC_PHY)
          check(!a.slverr && a.waits >= 1 && a.waits < 64, $sformatf(
                "%s: reset read of %s: pslverr %0b after %0d wait states",
                end_name(
                    e
                ),
                map[i].name,
                a.slverr,
                a.waits
                ));
        else
          check(!a.slverr && a.waits == 1, $sformatf(
                "%s: reset read of %s: pslverr %0b after %0d wait states",
                end_name(
                    e
                ),
                map[i].name,
                a.slverr,
                a.waits
                ));
        if (map[i].name == "NO_FRAMING") begin
          // Counts every cycle since the receive half left reset
          check(a.rdata > 0 && a.rdata <= a.done - released && a.rdata + 64 >= a.setup - released,
                $sformatf(
                "%s: NO_FRAMING reads %0d between cycles %0d and %0d after reset",
                end_name(
                    e
                ),
                a.rdata,
                a.setup - released,
                a.done - released
                ));
        end else begin
          check(a.rdata == map[i].reset_value, $sformatf(
                "%s: %s after reset reads 0x%08h, expected 0x%08h",
                end_name(
                    e
                ),
                map[i].name,
                a.rdata,
                map[i].reset_value
                ));
        end
      end
      expect_reg(e, REG_LANE_SEL, 0, '1, "LANE_SEL after reset");
      check(env.vif[1-e].rst_n === 1'b0, "far end left reset before the reset values were read");
      wait (env.vif[1-e].rst_n === 1'b1);
    endtask

    // Read every register that a write stores and compare with the shadow
    task compare_shadow(int e, string when);
      foreach (map[i]) begin
        bit [31:0] seen;
        if (map[i].access != ACC_RW) continue;
        read_reg(e, map[i].offset, seen);
        check(seen == shadow[e][map[i].offset], $sformatf(
              "%s: %s reads 0x%08h %s, expected 0x%08h",
              end_name(
                  e
              ),
              map[i].name,
              seen,
              when,
              shadow[e][map[i].offset]
              ));
      end
    endtask

    function bit [31:0] draw_repair();
      bit [31:0] value;
      value = env.rng.next();
      for (int j = 0; j < SPARE_LANES; j++)
      if (env.rng.chance(80)) value[8*j+:6] = 6'(env.rng.range(0, PHYS_LANES - 1));
      return value;
    endfunction

    task read_write(int e);
      foreach (map[i]) if (map[i].access == ACC_RW) shadow[e][map[i].offset] = map[i].reset_value;
      clear_causes(e);

      // Writes with random data and byte strobes
      foreach (map[i]) begin
        house_reg r;
        r = map[i];
        if (r.access != ACC_RW) continue;
        for (int k = 0; k < 12; k++) begin
          bit [31:0] data, merged;
          bit [ 3:0] strb;
          bit [31:0] cause;
          data = (r.name == "REPAIR") ? draw_repair() : env.rng.next();
          if (r.name == "CTRL") data[2:1] = 2'(env.rng.range(0, 3));
          strb   = (k < 2) ? 4'hF : 4'(env.rng.range((r.name == "REPAIR") ? 1 : 0, 15));
          merged = house_merge(shadow[e][r.offset], data, strb) & r.stored;
          write_reg(e, r.offset, data, strb);
          if (r.name == "REPAIR" && (shadow[e][REG_CTRL][0] || !house_repair_ok(
                  house_merge(shadow[e][r.offset], data, strb)
              ))) begin
            expect_reg(e, REG_CAUSE, CAUSE_CONFIG_ERR, CAUSE_CONFIG_ERR,
                       "CONFIG_ERR after an illegal REPAIR");
            clear_causes(e);
          end else begin
            shadow[e][r.offset] = merged;
            if (r.name == "REPAIR")
              expect_reg(e, REG_CAUSE, 0, CAUSE_CONFIG_ERR, "CONFIG_ERR after a legal REPAIR");
          end
          expect_reg(e, r.offset, shadow[e][r.offset], '1, $sformatf(
                     "%s after 0x%08h with strobes %04b", r.name, data, strb));
        end
      end
      compare_shadow(e, "after the writes");

      // Read-only registers ignore writes without an error
      foreach (map[i]) begin
        house_apb_t a;
        if (map[i].access == ACC_RW || map[i].access == ACC_RW1C) continue;
        access (e, 1, map[i].offset, env.rng.next(), 4'hF, a);
        check(!a.slverr, $sformatf("%s: write of %s ended with pslverr", end_name(e), map[i].name));
      end
      expect_reg(e, REG_ID, 32'hACF2_0001, '1, "ID after writes");
      expect_reg(e, REG_PARAMS, HOUSE_PARAMS, '1, "PARAMS after writes");
      compare_shadow(e, "after writes to read-only registers");

      // Address bits 1:0 are ignored
      for (int b = 1; b < 4; b++)
        expect_reg(e, REG_ID | 12'(b), 32'hACF2_0001, '1, "ID at an odd address");
      write_reg(e, REG_IRQ_EN | 12'h3, 32'h2A);
      shadow[e][REG_IRQ_EN] = 32'h2A;
      expect_reg(e, REG_IRQ_EN, 32'h2A, '1, "IRQ_EN written at offset 0x017");

      // Unmapped addresses
      begin
        bit [11:0] holes[$];
        holes = '{
            12'h038,
            12'h03C,
            12'h068,
            12'h06C,
            12'h07C,
            12'h080,
            12'h0FC,
            12'h100,
            12'h408,
            12'h814,
            12'h218,
            12'hC1C,
            12'h120,
            12'h824,
            12'hFFC,
            12'hFFF
        };
        repeat (8) begin
          bit [11:0] addr;
          do addr = 12'(env.rng.range(0, 4095)); while (house_mapped(addr));
          holes.push_back(addr);
        end
        foreach (holes[i]) begin
          house_apb_t a;
          access (e, 0, holes[i], 0, 0, a);
          check(a.slverr && a.rdata == 0, $sformatf(
                "%s: read of unmapped 0x%03h: pslverr %0b data 0x%08h",
                end_name(
                    e
                ),
                holes[i],
                a.slverr,
                a.rdata
                ));
          access (e, 1, holes[i], 32'hFFFF_FFFF, 4'hF, a);
          check(a.slverr, $sformatf(
                "%s: write of unmapped 0x%03h without pslverr", end_name(e), holes[i]));
        end
      end
      compare_shadow(e, "after writes to unmapped addresses");

      // CAUSE: write-one-to-clear with strobes
      write_reg(e, REG_REPAIR, {16'd0, 8'h80 | 8'd4, 8'h80 | 8'd4});
      expect_reg(e, REG_REPAIR, shadow[e][REG_REPAIR], '1, "REPAIR after a lane named twice");
      begin
        bit [31:0] cause;
        read_reg(e, REG_CAUSE, cause);
        check(cause[5], "CONFIG_ERR not set by a lane named twice");
        irq_and_clear(e, cause, CAUSE_CONFIG_ERR);
      end
      shadow[e][REG_IRQ_EN] = 0;

      // Back to the reset values
      write_reg(e, REG_CTRL, 0);
      write_reg(e, REG_REPAIR, 0);
      write_reg(e, REG_THRESH, 32'h0000_0203);
      write_reg(e, REG_ERASE, 0);
      write_reg(e, REG_LANE_SEL, 0);
      foreach (map[i]) if (map[i].access == ACC_RW) shadow[e][map[i].offset] = map[i].reset_value;
      compare_shadow(e, "after restoring the reset values");
    endtask

    // LANE registers of every lane once aligned, and selects past the last
    task lanes(int e);
      int d, framing;
      d = 1 - e;
      framing = -1;
      for (int r = 0; r < PHYS_LANES; r++)
        if (env.channel[d].source[r] == HOUSE_FRAMING) framing = r;
      for (int r = 0; r < PHYS_LANES; r++) begin
        bit [31:0] state, other;
        int dr, df;
        read_lane_reg(e, r, REG_LANE_STATE, state);
        check(state[2:0] == 3'b011 && state[13:8] == 6'(env.channel[d].source[r]), $sformatf(
              "%s: lane %0d LANE_STATE 0x%08h, expected locked, aligned, label %0d",
              end_name(
                  e
              ),
              r,
              state,
              env.channel[d].source[r]
              ));
        check(state[19:16] < LANE_W, $sformatf(
              "%s: lane %0d bit offset %0d", end_name(e), r, state[19:16]));
        dr = env.channel[d].delay_of(r);
        df = env.channel[d].delay_of(framing);
        if (r == framing)
          check(state[27:24] == SKEW_WORDS, $sformatf(
                "%s: framing lane %0d delay %0d, expected %0d",
                end_name(
                    e
                ),
                r,
                state[27:24],
                SKEW_WORDS
                ));
        else if ((dr - df) % LANE_W == 0)
          check(int'(state[27:24]) == SKEW_WORDS - (dr - df) / LANE_W, $sformatf(
                "%s: lane %0d delay %0d, %0d UI behind the framing lane",
                end_name(
                    e
                ),
                r,
                state[27:24],
                dr - df
                ));
        // Lanes with one bit phase share one offset
        for (int q = 0; q < r; q++)
        if ((env.channel[d].delay_of(q) - dr) % LANE_W == 0) begin
          read_lane_reg(e, q, REG_LANE_STATE, other);
          check(other[19:16] == state[19:16], $sformatf(
                "%s: lanes %0d and %0d of one bit phase have offsets %0d and %0d",
                end_name(
                    e
                ),
                q,
                r,
                other[19:16],
                state[19:16]
                ));
          break;
        end
      end

      for (int k = 0; k < 8; k++) begin
        int sel;
        sel = (k < 3) ? PHYS_LANES + k : env.rng.range(PHYS_LANES, 63);
        write_reg(e, REG_LANE_SEL, sel);
        expect_reg(e, REG_LANE_SEL, sel, '1, "LANE_SEL past the last lane");
        foreach (map[i]) begin
          bit [31:0] value;
          if (map[i].access != ACC_PHY || map[i].offset > REG_LANE_LOSSES) continue;
          read_phy(e, map[i].offset, value);
          check(value == 0, $sformatf(
                "%s: %s with LANE_SEL %0d reads 0x%08h", end_name(e), map[i].name, sel, value));
        end
      end
      write_reg(e, REG_LANE_SEL, 0);
    endtask

    virtual task run();
      start_watch();
      for (int d = 0; d < 2; d++) begin
        for (int r = 0; r < PHYS_LANES; r++) env.channel[d].set_skew(r, env.rng.range(0, 39));
        env.channel[d].set_phase(env.rng.range(0, 9));
      end
      env.channel[END_B].reverse();
      reset_values(END_A);
      reset_values(END_B);
      both_aligned();
      read_write(END_A);
      read_write(END_B);
      env.wait_tx_settled(END_A);
      env.wait_tx_settled(END_B);
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      both_aligned();
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      lanes(END_A);
      lanes(END_B);
      env.bring_up(1);
      env.traffic[END_A].gap_percent = 30;
      env.traffic[END_B].gap_percent = 30;
      env.start_traffic(END_A);
      env.start_traffic(END_B);
      env.wait_cycles(END_A, 4 * AM_PERIOD);
      env.finish();
      for (int d = 0; d < 2; d++)
        check(env.scoreboard[d].lost == 0 && env.scoreboard[d].unexpected == 0, $sformatf(
              "%s: beats lost or unexpected", env.scoreboard[d].name));
    endtask
  endclass

  //--------------------------------------------------------------------
  // lane_counters: receive counters of B, which receives from A
  //--------------------------------------------------------------------
  class test_counters extends house_common;
    localparam int E = END_B;
    localparam int D = END_A;

    longint base_beats;
    longint base_erased;
    int pos_list[$];

    function new(acf_lane_env env);
      super.new(env, "lane_counters");
    endfunction

    task restart_count();
      clear_counters(E);
      base_beats  = watch[E].rx_count;
      base_erased = watch[E].rx_erased;
    endtask

    task run_traffic(longint beats, int gap);
      longint budget;
      env.traffic[D].gap_percent = gap;
      env.start_traffic(D, beats);
      budget = 4 * beats + 8 * AM_PERIOD;
      while (!env.traffic_idle(
          D
      ) && budget > 0) begin
        env.wait_cycles(E, 64);
        budget -= 64;
      end
      check(budget > 0, "traffic did not finish");
      env.wait_cycles(E, 80);
    endtask

    task beats_and_erased(string what);
      expect_count(E, REG_BEATS, watch[E].rx_count - base_beats, {"BEATS ", what});
      expect_count(E, REG_ERASED, watch[E].rx_erased - base_erased, {"ERASED ", what});
    endtask

    task zero_lanes(string what);
      for (int r = 0; r < PHYS_LANES; r++) begin
        expect_lane(E, r, REG_LANE_PRBS_ERRS, 0, {"PRBS errors ", what});
        expect_lane(E, r, REG_LANE_BAD_MARKERS, 0, {"bad markers ", what});
        expect_lane(E, r, REG_LANE_LOSSES, 0, {"losses ", what});
      end
    endtask

    // BEATS and ERASED against the beats seen, with and without ERASE
    task plain_and_erase();
      mask_t mask;
      restart_count();
      foreach (map[i])
        if (map[i].access == ACC_PHY && map[i].offset >= REG_BEATS)
          expect_count(E, map[i].offset, 0, {map[i].name, " after CLEAR"});
      run_traffic(3000, 10);
      beats_and_erased("after traffic");
      check(watch[E].rx_count - base_beats >= 3000, "fewer beats seen than sent");

      mask = env.rng.next() | 32'h8000_0001;
      write_reg(E, REG_ERASE, mask);
      env.wait_cycles(E, 60);
      restart_count();
      watch[E].rx.delete();
      watch[E].keep_rx = 1;
      run_traffic(2000, 5);
      watch[E].keep_rx = 0;
      beats_and_erased("with ERASE set");
      check(watch[E].rx_erased - base_erased == $countones(mask) * (watch[E].rx_count - base_beats),
            "erasures differ from ERASE in some beat");
      foreach (watch[E].rx[i])
        check(watch[E].rx[i].erase == mask, $sformatf(
              "beat of cycle %0d erase 0x%08h with ERASE 0x%08h",
              watch[E].rx[i].cycle,
              watch[E].rx[i].erase,
              mask
              ));
      write_reg(E, REG_ERASE, 0);
      env.wait_cycles(E, 60);
    endtask

    // Framing words hit by 3 bit errors, apart and within 8 beats
    task undecodable();
      int framing, count, all_erased;
      longint last;
      framing = -1;
      for (int r = 0; r < PHYS_LANES; r++)
        if (env.channel[D].source[r] == HOUSE_FRAMING) framing = r;
      restart_count();
      watch[E].rx.delete();
      watch[E].keep_rx = 1;
      env.traffic[D].gap_percent = 0;
      env.traffic[D].word_max = 9;
      env.start_traffic(D);
      env.wait_cycles(E, 100);

      count = 0;
      last  = env.cycle[D];
      for (int i = 0; i < pos_list.size(); i++) begin
        longint t;
        int bits[$];
        t = far_cycle_at(D, pos_list[i], int'(last - env.cycle[D]) + 20);
        pick_bits(3, bits);
        foreach (bits[b]) env.channel[D].flip_tx(framing, t, bits[b]);
        $display("%s: framing word %0d of A (position %0d) gets 3 bit errors", name, t,
                 pos_list[i]);
        count++;
        last = t;
        if (i == pos_list.size() - 1) begin
          // A second one 5 beats later stops delivery
          pick_bits(3, bits);
          foreach (bits[b]) env.channel[D].flip_tx(framing, t + 5, bits[b]);
          count++;
          last = t + 5;
        end
      end
      while (env.cycle[D] < last + 3 * AM_PERIOD) env.wait_cycles(E, 16);
      env.stop_traffic(D);
      env.wait_cycles(E, 100);
      watch[E].keep_rx = 0;

      expect_count(E, REG_UNDECODABLE, count, "UNDECODABLE");
      beats_and_erased("with undecodable framing symbols");
      all_erased = 0;
      foreach (watch[E].rx[i])
        if (watch[E].rx[i].erase == '1) begin
          all_erased++;
          check(watch[E].rx[i].soc, "all-erased beat without SOC");
        end
      check(all_erased == count - 1, $sformatf(
            "%0d all-erased beats for %0d undecodable symbols, the last of which stops delivery",
            all_erased,
            count
            ));
      env.traffic[D].word_max = 17;
    endtask

    // PRBS errors on IDLE beats and spare lanes, and the beats not checked
    task prbs();
      int data_lane, spare_lane, framing;
      int counted[PHYS_LANES];
      framing = -1;
      for (int r = 0; r < PHYS_LANES; r++) begin
        counted[r] = 0;
        if (env.channel[D].source[r] == HOUSE_FRAMING) framing = r;
      end
      do
        data_lane = env.rng.range(0, PHYS_LANES - 1);
      while (env.channel[D].source[data_lane] >= HOUSE_FRAMING);
      do
        spare_lane = env.rng.range(0, PHYS_LANES - 1);
      while (env.channel[D].source[spare_lane] <= HOUSE_FRAMING);
      env.stop_traffic(D);
      env.wait_cycles(E, 40);
      clear_counters(E);

      // IDLE beats, one flip per period and lane
      for (int k = 0; k < 14; k++) begin
        longint t;
        int lane;
        lane = (k < 7) ? data_lane : (k < 11) ? spare_lane : framing;
        t = far_cycle_at(D, env.rng.range(MARKER_BEATS, AM_PERIOD - 1), 20 + k * AM_PERIOD);
        flip_once(D, lane, t, env.rng.range(0, LANE_W - 1));
        if (lane != framing) counted[lane]++;
      end
      // One sync bit, within the tolerance, is neither a PRBS error nor bad
      for (int k = 0; k < 2; k++)
        spoil_marker(D, data_lane, far_cycle_at(D, 0, 20 + (8 + k) * AM_PERIOD), 0, 1);
      env.wait_cycles(E, 16 * AM_PERIOD);

      // Data beats: spares still counted, data lanes not
      env.traffic[D].gap_percent = 0;
      env.start_traffic(D);
      env.wait_cycles(E, 40);
      for (int k = 0; k < 8; k++) begin
        longint t;
        int lane;
        lane = (k < 4) ? spare_lane : data_lane;
        t = far_cycle_at(D, env.rng.range(MARKER_BEATS, AM_PERIOD - 1), 20 + k * AM_PERIOD);
        flip_once(D, lane, t, env.rng.range(0, LANE_W - 1));
        if (lane == spare_lane) counted[lane]++;
      end
      env.wait_cycles(E, 9 * AM_PERIOD);
      env.stop_traffic(D);
      env.wait_cycles(E, 64);
      for (int r = 0; r < PHYS_LANES; r++)
        expect_lane(E, r, REG_LANE_PRBS_ERRS, counted[r], "PRBS errors");
      expect_lane(E, data_lane, REG_LANE_BAD_MARKERS, 0, "bad markers after one sync bit");
    endtask

    // Bad markers and a loss on one lane, at two threshold settings
    task markers();
      int lane;
      longint m;
      bit [31:0] state;
      do
        lane = env.rng.range(0, PHYS_LANES - 1);
      while (env.channel[D].source[lane] == HOUSE_FRAMING);
      env.stop_traffic(D);
      clear_counters(E);
      clear_causes(E);

      // Markers 1 to 7: bad, good, good with 3 sync errors, bad label,
      // good, then two bad in a row
      m = far_cycle_at(D, 0, 32);
      spoil_marker(D, lane, m, 0, 4);
      spoil_marker(D, lane, m + 2 * AM_PERIOD, 0, 3);
      spoil_marker(D, lane, m + 3 * AM_PERIOD, 2, 1);
      spoil_marker(D, lane, m + 5 * AM_PERIOD, 0, 6);
      spoil_marker(D, lane, m + 6 * AM_PERIOD, 2, 2);
      while (env.cycle[D] < m + 6 * AM_PERIOD + 40) env.wait_cycles(E, 16);
      expect_lane(E, lane, REG_LANE_BAD_MARKERS, 4, "bad markers");
      expect_lane(E, lane, REG_LANE_LOSSES, 1, "losses");
      expect_reg(E, REG_CAUSE, CAUSE_LANE_LOST, '1, "CAUSE after a loss");
      env.wait_aligned(E);
      env.wait_cycles(E, 5 * AM_PERIOD);
      read_lane_reg(E, lane, REG_LANE_STATE, state);
      check(state[1:0] == 2'b11, $sformatf("lane %0d not aligned again: 0x%08h", lane, state));
      expect_lane(E, lane, REG_LANE_BAD_MARKERS, 4, "bad markers after the relock");

      // Tolerance 1 and LOSS_MARKERS 0, which acts as 1
      write_reg(E, REG_THRESH, 32'h0000_0001);
      env.wait_cycles(E, 2 * AM_PERIOD);
      m = far_cycle_at(D, 0, 32);
      spoil_marker(D, lane, m, 0, 1);
      spoil_marker(D, lane, m + AM_PERIOD, 0, 2);
      while (env.cycle[D] < m + AM_PERIOD + 40) env.wait_cycles(E, 16);
      expect_lane(E, lane, REG_LANE_BAD_MARKERS, 5, "bad markers at tolerance 1");
      expect_lane(E, lane, REG_LANE_LOSSES, 2, "losses at LOSS_MARKERS 0");
      write_reg(E, REG_THRESH, 32'h0000_0203);
      env.wait_aligned(E);
      env.wait_cycles(E, 5 * AM_PERIOD);
      clear_counters(E);
      expect_lane(E, lane, REG_LANE_BAD_MARKERS, 0, "bad markers after CLEAR");
      expect_lane(E, lane, REG_LANE_LOSSES, 0, "losses after CLEAR");
      clear_causes(E);
    endtask

    // Three dead lanes, two of them named in REPAIR: the third erased
    task dead_lanes();
      int dead[3];
      bit [31:0] value;
      house_labels_t labels;
      longint kill;
      int label3;
      dead[0] = env.rng.range(0, 9);
      dead[1] = env.rng.range(10, 19);
      dead[2] = env.rng.range(20, 29);
      value   = {16'd0, 8'h80 | 8'(dead[1]), 8'h80 | 8'(dead[0])};
      labels  = house_map(value);
      label3  = int'(labels[dead[2]]);
      env.stop_traffic(D);
      clear_counters(E);
      kill = far_cycle_at(D, 12, 16);
      while (env.cycle[D] < kill) @(posedge env.vif[D].clk);
      env.channel[D].set_mode(dead[0], CH_STUCK0);
      env.channel[D].set_mode(dead[1], CH_STUCK1);
      env.channel[D].set_mode(dead[2], CH_NOISE);
      env.wait_cycles(E, 4 * AM_PERIOD);
      for (int i = 0; i < 3; i++) begin
        expect_lane(E, dead[i], REG_LANE_BAD_MARKERS, 2, "bad markers of a dead lane");
        expect_lane(E, dead[i], REG_LANE_LOSSES, 1, "losses of a dead lane");
      end

      env.set_tx_mode(D, 0);
      env.set_repair(D, value);
      env.restart_rx(E);
      env.wait_aligned(E);
      env.set_tx_mode(D, 1);
      env.wait_cycles(E, 2 * AM_PERIOD);
      restart_count();
      watch[E].rx.delete();
      watch[E].keep_rx = 1;
      run_traffic(2000, 10);
      watch[E].keep_rx = 0;
      beats_and_erased("with a dead lane beyond the spares");
      check(watch[E].rx_erased - base_erased == watch[E].rx_count - base_beats, $sformatf(
            "%0d erasures in %0d beats with one lane beyond the spares",
            watch[E].rx_erased - base_erased,
            watch[E].rx_count - base_beats
            ));
      foreach (watch[E].rx[i])
        check(watch[E].rx[i].erase == mask_t'(1) << label3, $sformatf(
              "beat of cycle %0d erase 0x%08h, lane %0d (label %0d) is dead",
              watch[E].rx[i].cycle,
              watch[E].rx[i].erase,
              dead[2],
              label3
              ));
      expect_count(E, REG_NO_FRAMING, 0, "NO_FRAMING with the framing lane up");

      heal(D);
      env.set_tx_mode(D, 0);
      env.set_repair(D, 0);
      env.restart_rx(E);
      env.wait_aligned(E);
      env.set_tx_mode(D, 1);
    endtask

    // NO_FRAMING while the framing lane is dead, and still after it is back
    task no_framing();
      int framing;
      longint kill, first, second;
      house_apb_t a1, a2;
      bit [31:0] high;
      framing = -1;
      for (int r = 0; r < PHYS_LANES; r++)
        if (env.channel[D].source[r] == HOUSE_FRAMING) framing = r;
      env.wait_aligned(E);
      clear_counters(E);
      env.wait_cycles(E, 3 * AM_PERIOD);
      expect_count(E, REG_NO_FRAMING, 0, "NO_FRAMING with the framing lane up");

      // No traffic: NO_FRAMING counts cycles, not beats
      env.stop_traffic(D);
      clear_counters(E);
      kill = watch[E].cyc;
      env.channel[D].set_mode(framing, CH_STUCK0);
      env.wait_cycles(E, 5 * AM_PERIOD);
      access (E, 0, REG_NO_FRAMING, 0, 0, a1);
      read_reg(E, REG_NO_FRAMING + 12'h4, high);
      check(!a1.slverr && high == 0, "NO_FRAMING read failed");
      env.wait_cycles(E, 3 * AM_PERIOD + 17);
      access (E, 0, REG_NO_FRAMING, 0, 0, a2);
      first  = a1.rdata;
      second = a2.rdata;
      check(!a2.slverr, "NO_FRAMING read failed");
      check(
          second - first >= (a2.setup - a1.setup) - 24 && second - first <= (a2.done - a1.done) + 24,
          $sformatf(
          "NO_FRAMING rose by %0d over %0d cycles with the framing lane dead",
          second - first,
          a2.setup - a1.setup
          ));
      check(
          second <= a2.done - kill + 4 && second + (LOSS_MARKERS_RESET + 2) * AM_PERIOD >= a2.setup - kill,
          $sformatf(
          "NO_FRAMING %0d, %0d cycles after the framing lane died", second, a2.setup - kill));
      expect_reg(E, REG_CAUSE, CAUSE_FRAMING_LOST, CAUSE_FRAMING_LOST, "FRAMING_LOST");

      heal(D);
      env.wait_aligned(E);
      env.wait_cycles(E, 2 * AM_PERIOD);
      read_count(E, REG_NO_FRAMING, first);
      env.wait_cycles(E, 3 * AM_PERIOD);
      read_count(E, REG_NO_FRAMING, second);
      check(second == first, $sformatf(
            "NO_FRAMING still counts with the framing lane back: %0d then %0d", first, second));
      env.stop_traffic(D);
      clear_causes(E);
    endtask

    // A high word returns the bits captured by the latest low-word read
    task capture();
      longint value;
      bit [31:0] high;
      run_traffic(300, 0);
      read_count(E, REG_BEATS, value);
      check(value > 0, "BEATS is zero before the capture check");
      foreach (map[i])
        if (map[i].access == ACC_HIGH) begin
          read_reg(E, map[i].offset, high);
          check(high == 0, $sformatf("%s reads 0x%08h below 2^32 events", map[i].name, high));
        end
    endtask

    function void phase(string what);
      $display("%s: %s from A cycle %0d, B cycle %0d", name, what, env.cycle[D], watch[E].cyc);
    endfunction

    virtual task run();
      start_watch();
      for (int d = 0; d < 2; d++) begin
        for (int r = 0; r < PHYS_LANES; r++) env.channel[d].set_skew(r, env.rng.range(0, 39));
        env.channel[d].set_phase(env.rng.range(0, 9));
      end
      env.bring_up(1);
      pos_list = '{
          MARKER_BEATS,
          AM_PERIOD - 1,
          env.rng.range(MARKER_BEATS + 1, AM_PERIOD - 2),
          env.rng.range(MARKER_BEATS + 1, AM_PERIOD - 2),
          MARKER_BEATS + 10
      };
      phase("BEATS and ERASED");
      plain_and_erase();
      phase("UNDECODABLE");
      undecodable();
      phase("PRBS errors");
      prbs();
      phase("bad markers");
      markers();
      phase("dead lanes");
      dead_lanes();
      phase("NO_FRAMING");
      no_framing();
      phase("capture");
      capture();
      clear_counters(E);
      foreach (map[i])
        if (map[i].access == ACC_PHY && map[i].offset >= REG_BEATS && map[i].offset != REG_NO_FRAMING)
          expect_count(E, map[i].offset, 0, {map[i].name, " after the last CLEAR"});
      zero_lanes("after the last CLEAR");
      $display(
          "%s: per-lane counter saturation at 0xFFFFFFFF and high words above zero need 2^32 events and were not reached",
          name);
      env.finish();
    endtask
  endclass

  //--------------------------------------------------------------------
  // lane_causes: each cause by its own case, irq and clearing
  //--------------------------------------------------------------------
  class test_causes extends house_common;
    function new(acf_lane_env env);
      super.new(env, "lane_causes");
    endfunction

    task quiet(string when);
      for (int e = 0; e < 2; e++) begin
        clear_causes(e);
        expect_reg(e, REG_CAUSE, 0, '1, {"CAUSE ", when});
        check(env.vif[e].irq === 1'b0, $sformatf("%s: irq high %s", end_name(e), when));
      end
    endtask

    function int framing_lane(int d);
      for (int r = 0; r < PHYS_LANES; r++) if (env.channel[d].source[r] == HOUSE_FRAMING) return r;
      return -1;
    endfunction

    // The cause with its enable set before the event, then every enable.
    // With heal set the channel is made clean and the receiver aligned
    // again before the enables and the clearing, so that no event of the
    // fault itself comes in between.
    task provoke(int e, bit [31:0] bit_of, bit [31:0] exact_mask, int budget, string what,
                 bit heal_first = 0);
      int waited;
      bit [31:0] cause;
      write_reg(e, REG_IRQ_EN, bit_of);
      wait_cause(e, bit_of, budget, waited, cause);
      $display("%s: %s seen after %0d cycles, CAUSE 0x%02h", name, what, waited, cause);
      check((cause & exact_mask) == bit_of, $sformatf(
            "%s: %s: CAUSE 0x%02h, expected 0x%02h under 0x%02h",
            end_name(
                e
            ),
            what,
            cause,
            bit_of,
            exact_mask
            ));
      env.wait_cycles(e, 2);
      check(env.vif[e].irq === 1'b1, $sformatf("%s: %s without irq", end_name(e), what));
      if (heal_first) begin
        heal(1 - e);
        env.wait_aligned(e);
      end
      env.wait_cycles(e, 3 * AM_PERIOD);
      read_reg(e, REG_CAUSE, cause);
      check((cause & bit_of) != 0, $sformatf("%s: %s cleared by itself", end_name(e), what));
      irq_and_clear(e, cause, bit_of);
    endtask

    // Beats of direction d may be dropped from now until tolerate(d, 0).
    // The model has no overflow, so its window of optional beats is set
    // here directly.
    function void tolerate(int d, bit on);
      acf_lane_rx_model m;
      m = env.model[d];
      if (on) begin
        m.optional_from = env.cycle[d] - acf_lane_rx_model::PIPE_SLACK;
        m.optional_to   = NEVER - 1;
        foreach (m.items[i]) if (m.items[i].t >= m.optional_from) m.items[i].optional = 1;
      end else m.optional_to = env.cycle[d];
    endfunction

    virtual task run();
      int lane, p, q;
      start_watch();
      env.bring_up(1);
      env.traffic[END_A].gap_percent = 10;
      env.traffic[END_B].gap_percent = 10;
      env.start_traffic(END_A);
      env.start_traffic(END_B);
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      quiet("after bring-up");

      // CONFIG_ERR, at both ends
      for (int e = 0; e < 2; e++) begin
        write_reg(e, REG_IRQ_EN, CAUSE_CONFIG_ERR);
        write_reg(e, REG_REPAIR, {16'd0, 8'h00, 8'h80 | 8'(PHYS_LANES + e)});
        provoke(e, CAUSE_CONFIG_ERR, 32'h3F, 8, "CONFIG_ERR");
      end

      // LANE_LOST: a data lane turns to noise
      lane = env.rng.range(0, DATA_LANES - 1);
      env.channel[END_A].set_mode(lane, CH_NOISE);
      provoke(END_B, CAUSE_LANE_LOST, 32'h3F, (LOSS_MARKERS_RESET + 1) * AM_PERIOD + 64,
              "LANE_LOST", 1);
      quiet("after the lane came back");

      // FRAMING_LOST: the framing lane dies
      env.channel[END_A].set_mode(framing_lane(END_A), CH_STUCK1);
      provoke(END_B, CAUSE_FRAMING_LOST,
              CAUSE_SKEW | CAUSE_CONFLICT | CAUSE_OVERFLOW | CAUSE_CONFIG_ERR | CAUSE_FRAMING_LOST,
              (LOSS_MARKERS_RESET + 1) * AM_PERIOD + 64, "FRAMING_LOST", 1);
      quiet("after the framing lane came back");

      // SKEW: a data lane 55 UI behind the framing lane from reset on
      env.stop_traffic(END_A);
      env.stop_traffic(END_B);
      lane = env.rng.range(0, DATA_LANES - 1);
      for (int r = 0; r < PHYS_LANES; r++) env.channel[END_A].set_skew(r, 0);
      env.channel[END_A].set_skew(lane, 55);
      env.bring_up(1);
      provoke(END_B, CAUSE_SKEW, 32'h3F, 8 * AM_PERIOD, "SKEW");
      begin
        bit [31:0] state;
        read_lane_reg(END_B, lane, REG_LANE_STATE, state);
        check(
            state[2:0] == 3'b101, $sformatf(
            "lane %0d 55 UI late: LANE_STATE 0x%08h, expected locked and out of range", lane, state
            ));
      end
      env.wait_cycles(END_B, 2 * AM_PERIOD);
      expect_reg(END_B, REG_CAUSE, 0, '1, "CAUSE with the lane still out of range");
      env.channel[END_A].set_skew(lane, 0);

      // CONFLICT: transmit lane p copied onto receive lanes p and q
      p = env.rng.range(0, DATA_LANES - 1);
      q = (p + env.rng.range(1, DATA_LANES - 1)) % DATA_LANES;
      env.channel[END_A].set_source(q, p);
      env.bring_up(1);
      provoke(END_B, CAUSE_CONFLICT, 32'h3F, 8 * AM_PERIOD, "CONFLICT");
      watch[END_B].rx.delete();
      watch[END_B].keep_rx = 1;
      env.traffic[END_A].gap_percent = 10;
      env.start_traffic(END_A, 500);
      env.wait_cycles(END_B, 700);
      watch[END_B].keep_rx = 0;
      check(watch[END_B].rx.size() >= 500, "beats missing with a copied lane");
      foreach (watch[END_B].rx[i])
        check(watch[END_B].rx[i].erase == ((mask_t'(1) << p) | (mask_t'(1) << q)), $sformatf(
              "copied lane %0d onto %0d: erase 0x%08h", p, q, watch[END_B].rx[i].erase));
      heal(END_A);
      env.bring_up(1);
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      quiet("after the copy was removed");

      // OVERFLOW: A's clock 15% fast fills B's FIFO
      env.traffic[END_A].gap_percent = 0;
      env.traffic[END_A].word_max = 4;
      env.start_traffic(END_B);
      begin
        longint sent, seen, overflows, beats;
        clear_counters(END_B);
        tolerate(END_A, 1);
        sent = env.tx[END_A].beats_sent;
        seen = watch[END_B].rx_count;
        env.start_traffic(END_A);
        env.set_clock(END_A, env.vif[END_B].clk_period / 1.15);
        write_reg(END_B, REG_IRQ_EN, CAUSE_OVERFLOW);
        begin
          int waited;
          bit [31:0] cause;
          wait_cause(END_B, CAUSE_OVERFLOW, 20 * AM_PERIOD, waited, cause);
          check(cause == CAUSE_OVERFLOW, $sformatf("CAUSE 0x%02h with the FIFO overflowing", cause
                ));
          check(env.vif[END_B].irq === 1'b1, "OVERFLOW without irq");
        end
        env.wait_cycles(END_A, 4 * AM_PERIOD);
        env.set_clock(END_A, env.vif[END_B].clk_period);
        env.stop_traffic(END_A);
        env.wait_cycles(END_B, 200);
        tolerate(END_A, 0);
        sent = env.tx[END_A].beats_sent - sent;
        seen = watch[END_B].rx_count - seen;
        read_count(END_B, REG_OVERFLOWS, overflows);
        read_count(END_B, REG_BEATS, beats);
        $display("%s: %0d beats sent, %0d delivered, OVERFLOWS %0d", name, sent, seen, overflows);
        check(beats == seen, $sformatf("BEATS %0d with %0d delivered", beats, seen));
        check(overflows > 0 && overflows <= sent - seen, $sformatf(
              "OVERFLOWS %0d with %0d beats lost", overflows, sent - seen));
        begin
          bit [31:0] cause;
          read_reg(END_B, REG_CAUSE, cause);
          irq_and_clear(END_B, cause, CAUSE_OVERFLOW);
        end
      end
      env.traffic[END_A].word_max = 17;
      env.wait_aligned(END_B);
      env.start_traffic(END_A);
      env.wait_cycles(END_A, 4 * AM_PERIOD);
      quiet("at the end");
      env.finish();
    endtask
  endclass

  //--------------------------------------------------------------------
  // lane_first_cycle: transfers around the end of each reset
  //--------------------------------------------------------------------
  class test_first_cycle extends house_common;
    bit holding[2];
    longint settled[2];

    function new(acf_lane_env env);
      super.new(env, "lane_first_cycle");
    endfunction

    // Present one beat from the current half cycle until it is taken
    task hold_beat(int e, beat_t data);
      virtual acf_lane_if v;
      v = env.vif[e];
      holding[e] = 1;
      forever begin
        v.tx_in_valid = 1;
        v.tx_in_soc   = 1;
        v.tx_in_data  = data;
        @(posedge v.clk);
        if (v.tx_in_ready === 1'b1 && v.rst_n === 1'b1) break;
        @(negedge v.clk);
        #(v.clk_period / 4.0);
      end
      holding[e] = 0;
    endtask

    // The access phase of a transfer whose setup is already on the bus
    task finish_access(int e, output int waits, output bit [31:0] rdata, output bit slverr);
      virtual acf_lane_if v;
      v = env.vif[e];
      @(posedge v.clk);
      @(negedge v.clk);
      v.penable = 1;
      waits = 0;
      forever begin
        @(posedge v.clk);
        if (v.pready === 1'b1 || waits > 200) break;
        waits++;
      end
      rdata  = v.prdata;
      slverr = (v.pslverr === 1'b1);
      @(negedge v.clk);
      env.apb[e].release_bus();
      env.apb[e].busy = 0;
    endtask

    function void setup(int e, bit write, bit [11:0] addr, bit [31:0] data);
      virtual acf_lane_if v;
      v = env.vif[e];
      env.apb[e].busy = 1;
      v.psel = 1;
      v.penable = 0;
      v.pwrite = write;
      v.paddr = addr;
      v.pwdata = data;
      v.pstrb = write ? 4'hF : 4'h0;
    endfunction

    // rst_n of end e in mid-traffic; kind 0 writes CTRL, 1 reads ID and 2
    // reads BEATS with its setup phase `delay` cycles after the edge that
    // first samples rst_n high, a beat offered from the same cycle on
    task block_reset(int e, int kind, int delay);
      virtual acf_lane_if v;
      int waits;
      bit [31:0] rdata;
      bit slverr;
      bit ready_early, first_seen;
      beat_t beat;
      v = env.vif[e];
      beat = env.rng.beat();
      env.stop_traffic(e);
      fork
        env.reset_block(e, env.rng.range(4, 12));
        begin
          // An access held through the reset must wait
          @(negedge v.rst_n);
          @(negedge v.clk);
          setup(e, 0, REG_ID, 0);
          @(negedge v.clk);
          v.penable = 1;
          while (v.rst_n !== 1'b1) begin
            @(posedge v.clk);
            if (v.rst_n === 1'b1) break;
            check(v.pready === 1'b0 && v.tx_in_ready === 1'b0 && v.rx_out_valid === 1'b0, $sformatf(
                  "%s: pready %b, tx_in_ready %b, rx_out_valid %b in reset",
                  end_name(
                      e
                  ),
                  v.pready,
                  v.tx_in_ready,
                  v.rx_out_valid
                  ));
          end
        end
      join_any

      // rst_n rose at this falling edge. tx_in_ready must stay low up to the
      // edge that ends the first cycle after reset.
      #(v.clk_period / 4.0);
      first_seen = 0;
      fork
        begin
          @(posedge v.clk);
          ready_early = (v.tx_in_ready === 1'b1);
          @(posedge v.clk);
          ready_early |= (v.tx_in_ready === 1'b1);
          first_seen = 1;
        end
      join_none
      env.apb[e].release_bus();
      repeat (delay) begin
        @(posedge v.clk);
        @(negedge v.clk);
        #(v.clk_period / 4.0);
      end
      case (kind)
        0: setup(e, 1, REG_CTRL, CTRL_TX_ACTIVE);
        1: setup(e, 0, REG_ID, 0);
        default: setup(e, 0, REG_BEATS, 0);
      endcase
      fork
        hold_beat(e, beat);
      join_none
      finish_access(e, waits, rdata, slverr);
      wait (first_seen);
      check(!ready_early, $sformatf(
            "%s: tx_in_ready high in the first cycle after reset", end_name(e)));
      case (kind)
        0:
        check(waits == 1 && !slverr, $sformatf(
              "%s: CTRL write in the first cycle: %0d wait states, pslverr %0b",
              end_name(
                  e
              ),
              waits,
              slverr
              ));
        1:
        check(waits == 1 && !slverr && rdata == 32'hACF2_0001, $sformatf(
              "%s: ID read in the first cycle: %0d wait states, pslverr %0b, 0x%08h",
              end_name(
                  e
              ),
              waits,
              slverr,
              rdata
              ));
        default:
        check(waits >= 1 && waits < 64 && rdata == 0, $sformatf(
              "%s: BEATS read in the first cycle: %0d wait states, pslverr %0b, 0x%08h",
              end_name(
                  e
              ),
              waits,
              slverr,
              rdata
              ));
      endcase
      if (kind != 0) env.set_tx_mode(e, 1);
      else expect_reg(e, REG_CTRL, CTRL_TX_ACTIVE, '1, "CTRL written in the first cycle");
      check(watch[e].first_marker == watch[e].reset_end + 4, $sformatf(
            "%s: first marker in cycle %0d after reset",
            end_name(
                e
            ),
            watch[e].first_marker - watch[e].reset_end
            ));
      while (holding[e]) @(posedge v.clk);
      expect_reg(e, REG_STATUS, 0, STATUS_RX_RESET, "STATUS.RX_RESET after reset");
      both_aligned();
      env.start_traffic(e);
    endtask

    // The beats end e received are the far end's beats in order, each
    // after a gap at a codeword start, and none is missing among those
    // sent after cycle `settled` of the far end
    function void stream_check(int e, longint settled);
      int d, next, delivered, skipped_late;
      d = 1 - e;
      next = 0;
      delivered = 0;
      skipped_late = 0;
      foreach (watch[e].rx[i]) begin
        house_rx_t b;
        int found;
        b = watch[e].rx[i];
        if (b.erase == '1) begin
          check(b.soc, $sformatf(
                "%s: all-erased beat of cycle %0d without SOC", end_name(e), b.cycle));
          continue;
        end
        found = -1;
        for (int k = next; k < watch[d].sent.size(); k++) begin
          bit same;
          same = (watch[d].sent[k].soc == b.soc);
          for (int l = 0; l < DATA_LANES && same; l++)
          if (!b.erase[l] && b.data[LANE_W*l+:LANE_W] != watch[d].sent[k].data[LANE_W*l+:LANE_W])
            same = 0;
          if (same) begin
            found = k;
            break;
          end
        end
        check(found >= 0, $sformatf(
              "%s: beat of cycle %0d is no later beat of %s", end_name(e), b.cycle, end_name(d)));
        if (found < 0) continue;
        if (found > next && delivered > 0) begin
          check(b.soc, $sformatf(
                "%s: delivery resumed at beat %0d of %s without a codeword start",
                end_name(
                    e
                ),
                found,
                end_name(
                    d
                )
                ));
          for (int k = next; k < found; k++) if (watch[d].sent[k].cycle > settled) skipped_late++;
        end
        next = found + 1;
        delivered++;
      end
      for (int k = next; k < watch[d].sent.size(); k++)
      if (watch[d].sent[k].cycle > settled) skipped_late++;
      check(skipped_late == 0, $sformatf(
            "%s: %0d beats of %s sent after it settled were not delivered",
            end_name(
                e
            ),
            skipped_late,
            end_name(
                d
            )
            ));
      check(delivered > 1000, $sformatf("%s: only %0d beats delivered", end_name(e), delivered));
      $display("%s: %s delivered %0d of %0d beats of %s in order", name, end_name(e), delivered,
               watch[d].sent.size(), end_name(d));
    endfunction

    // LANE_STATE fields of lane r of end e as the model sees it
    function bit [31:0] lane_state_expected(int e, int r);
      acf_lane_rx_model m;
      m = env.model[1-e];
      if (r >= PHYS_LANES || !m.lane_aligned(r)) return 0;
      return LANE_STATE_LOCKED | LANE_STATE_ALIGNED | (32'(m.label[r]) << 8);
    endfunction

    // phy_rx_rst_n of end e alone in mid-traffic. Kind 3 has a read under
    // way when the reset arrives; the first cycle after it carries a read
    // of BEATS (kinds 0 and 3), ID (1) or STATUS (2).
    task receive_reset(int e, int kind);
      virtual acf_lane_if v;
      int waits;
      bit [31:0] rdata;
      bit slverr;
      longint taken, rise, fall;
      bit checked_done, reads_done, reset_done;
      v = env.vif[e];
      taken = env.traffic[e].taken;
      checked_done = 0;
      reads_done = 0;
      reset_done = 0;

      fork
        begin
          if (kind == 3) begin
            wait (watch[e].in_access);
            @(posedge v.clk);
          end else env.wait_cycles(e, env.rng.range(0, 20));
          env.reset_phy_rx(e, env.rng.range(32, 48));
          reset_done = 1;
        end
        begin
          if (kind == 3) begin
            house_apb_t a;
            bit [31:0] expected;
            expected = lane_state_expected(e, env.regs[e].lane_sel);
            fork
              access (e, 0, REG_LANE_STATE, 0, 0, a);
              begin
                @(negedge v.phy_rx_rst_n);
                fall = watch[e].cyc;
              end
            join

            // Cut in the cycle after the clk side enters reset, unless its
            // answer came before
            $display("%s: %s read under way at a receive reset: pslverr %0b in cycle %0d after the fall",
                     name, end_name(e), a.slverr, a.done - fall);
            if (a.slverr)
              check(a.rdata == 0 && a.done >= fall + RX_RESET_ENTRY &&
                        a.done <= fall + RX_RESET_ENTRY + 1, $sformatf(
                    "%s: read cut by a receive reset: pslverr %0d cycles after the fall, 0x%08h",
                    end_name(
                        e
                    ),
                    a.done - fall,
                    a.rdata
                    ));
            else
              check((a.rdata & 32'h3F03) == expected, $sformatf(
                    "%s: read under way at a receive reset answered 0x%08h, expected 0x%08h",
                    end_name(
                        e
                    ),
                    a.rdata,
                    expected
                    ));
          end
          if (v.phy_rx_rst_n !== 1'b0) @(negedge v.phy_rx_rst_n);
          if (kind != 3) fall = watch[e].cyc;

          // Reads inside the reset, the first one's access phase from the
          // fourth edge after the fall on. Each is judged only if the reset
          // still holds when it ends.
          begin
            house_apb_t a;
            env.wait_cycles(e, RX_RESET_ENTRY - 1);
            access (e, 0, REG_STATUS, 0, 0, a);
            if (v.phy_rx_rst_n === 1'b0)
              check(a.rdata[0] == 1 && a.waits == 1 && !a.slverr, $sformatf(
                    "%s: STATUS 0x%02h in a receive reset", end_name(e), a.rdata));
            access (e, 0, env.rng.chance(50) ? REG_LANE_STATE : REG_UNDECODABLE, 0, 0, a);
            if (v.phy_rx_rst_n === 1'b0)
              check(a.slverr && a.rdata == 0 && a.waits == 1, $sformatf(
                    "%s: PHY read in a receive reset: pslverr %0b after %0d wait states, 0x%08h",
                    end_name(
                        e
                    ),
                    a.slverr,
                    a.waits,
                    a.rdata
                    ));
            access (e, 0, REG_BEATS + 12'h4, 0, 0, a);
            if (v.phy_rx_rst_n === 1'b0)
              check(!a.slverr && a.waits == 1, $sformatf(
                    "%s: BEATS high word in a receive reset: pslverr %0b after %0d wait states",
                    end_name(
                        e
                    ),
                    a.slverr,
                    a.waits
                    ));
            checked_done = (v.phy_rx_rst_n === 1'b0);
          end
          reads_done = 1;
        end
      join_any
      wait (reads_done);
      check(checked_done, $sformatf("%s: receive reset ended before its reads", end_name(e)));
      if (v.phy_rx_rst_n !== 1'b1) @(posedge v.phy_rx_rst_n);
      rise = watch[e].cyc;

      // First cycle after the receive reset
      case (kind)
        1: setup(e, 0, REG_ID, 0);
        2: setup(e, 0, REG_STATUS, 0);
        default: setup(e, 0, REG_BEATS, 0);
      endcase
      finish_access(e, waits, rdata, slverr);
      wait (reset_done);
      if (kind == 1)
        check(waits == 1 && !slverr && rdata == 32'hACF2_0001, $sformatf(
              "%s: ID read after a receive reset: %0d wait states, pslverr %0b",
              end_name(
                  e
              ),
              waits,
              slverr
              ));
      else if (kind == 2)
        check(waits == 1 && !slverr && rdata[0] == 1, $sformatf(
              "%s: STATUS read after a receive reset: %0d wait states, pslverr %0b, 0x%02h",
              end_name(
                  e
              ),
              waits,
              slverr,
              rdata
              ));
      else
        check(waits == 1 && slverr && rdata == 0, $sformatf(
              "%s: BEATS read after a receive reset: %0d wait states, pslverr %0b, 0x%08h",
              end_name(
                  e
              ),
              waits,
              slverr,
              rdata
              ));

      // RX_RESET low once the clk side has left reset, at the third or
      // fourth edge after the rise. The first read ends at the third, so
      // the next access phase starts at the fifth.
      begin
        house_apb_t a;
        access (e, 0, REG_STATUS, 0, 0, a, rise + RX_RESET_EXIT + 2);
        check(a.rdata[0] == 0, $sformatf(
              "%s: STATUS 0x%02h in cycle %0d after the receive reset",
              end_name(
                  e
              ),
              a.rdata,
              a.setup - rise
              ));
        access (e, 0, REG_LANE_LOSSES, 0, 0, a);
        check(!a.slverr && a.rdata == 0, $sformatf(
              "%s: LANE_LOSSES 0x%08h, pslverr %0b after the receive reset",
              end_name(
                  e
              ),
              a.rdata,
              a.slverr
              ));
      end
      check(env.traffic[e].taken > taken, $sformatf(
            "%s: no beat taken while the receive half was in reset", end_name(e)));

      env.wait_aligned(e);
      env.wait_cycles(e, 2 * AM_PERIOD);
      begin
        int first, late;
        first = -1;
        late  = 0;
        foreach (watch[e].rx[i]) begin
          if (watch[e].rx[i].cycle > fall && watch[e].rx[i].cycle <= fall + RX_RESET_ENTRY) late++;
          check(watch[e].rx[i].cycle <= fall + RX_RESET_ENTRY ||
                    watch[e].rx[i].cycle > rise + RX_RESET_EXIT, $sformatf(
                "%s: beat at rx_out in cycle %0d, inside the receive reset (cycles %0d to %0d)",
                end_name(
                    e
                ),
                watch[e].rx[i].cycle,
                fall,
                rise
                ));
          if (first < 0 && watch[e].rx[i].cycle > rise) first = i;
        end
        check(first >= 0 && watch[e].rx[first].soc, $sformatf(
              "%s: delivery after the receive reset did not resume at a codeword start", end_name(e)
              ));
        $display("%s: %s receive reset kind %0d: %0d beats delivered after the fall", name,
                 end_name(e), kind, late);
      end
    endtask

    virtual task run();
      start_watch();
      env.bring_up(1);
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = 0;
        env.start_traffic(e);
      end
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      // Beats sent before the record starts may still arrive, so the
      // receive record starts later
      for (int e = 0; e < 2; e++) watch[e].keep_sent = 1;
      env.wait_cycles(END_A, 100);
      for (int e = 0; e < 2; e++) begin
        watch[e].rx.delete();
        watch[e].keep_rx = 1;
      end
      for (int e = 0; e < 2; e++)
        for (int kind = 0; kind < 6; kind++) begin
          block_reset(e, kind % 3, kind / 3);
          env.wait_cycles(e, 2 * AM_PERIOD);
        end
      for (int e = 0; e < 2; e++) for (int kind = 0; kind < 4; kind++) receive_reset(e, kind);
      env.wait_cycles(END_A, 4 * AM_PERIOD);
      settled[END_A] = watch[END_A].cyc;
      settled[END_B] = watch[END_B].cyc;
      env.wait_cycles(END_A, 4 * AM_PERIOD);
      env.stop_traffic(END_A);
      env.stop_traffic(END_B);
      env.wait_cycles(END_A, 100);
      stream_check(END_A, settled[END_B]);
      stream_check(END_B, settled[END_A]);
      env.finish();
    endtask
  endclass

  task automatic run_house_test(input string name, input acf_lane_env env, output bit known);
    acf_lane_test test;
    test_regs regs;
    test_counters counters;
    test_causes causes;
    test_first_cycle first_cycle;
    known = 1;
    case (name)
      "lane_regs": begin
        regs = new(env);
        test = regs;
      end
      "lane_counters": begin
        counters = new(env);
        test = counters;
      end
      "lane_causes": begin
        causes = new(env);
        test   = causes;
      end
      "lane_first_cycle": begin
        first_cycle = new(env);
        test = first_cycle;
      end
      default: known = 0;
    endcase
    if (known) test.run();
    else acf_lane_tests_config_pkg::run_config_test(name, env, known);
  endtask

endpackage
