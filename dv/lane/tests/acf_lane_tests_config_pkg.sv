// Lane tests of configuration changes, and the watcher and APB driver that
// the housekeeping tests share

`ifndef ACF_LANE_TESTS_CONFIG_PKG_SV
`define ACF_LANE_TESTS_CONFIG_PKG_SV

package acf_lane_tests_config_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;
  import acf_lane_tests_pkg::*;

  // Line code, kept apart from the model on purpose
  localparam bit [9:0] HOUSE_SYNC_LOW = 10'h389;
  localparam bit [9:0] HOUSE_SYNC_HIGH = 10'h21B;
  localparam bit [9:0] HOUSE_TRAIN = 10'h1B5;
  localparam bit [9:0] HOUSE_IDLE = 10'h072;
  localparam bit [9:0] HOUSE_DATA = 10'h32B;
  localparam bit [9:0] HOUSE_SOC = 10'h28C;
  localparam int HOUSE_FRAMING = 32;

  localparam int KIND_TRAIN = 1;
  localparam int KIND_IDLE = 2;
  localparam int KIND_DATA = 4;
  localparam int KIND_SOC = 8;

  typedef bit [PHYS_LANES-1:0][5:0] house_labels_t;

  // Label of a 20-bit label word, or -1 when its fields disagree
  function automatic int house_label(bit [19:0] word);
    bit [5:0] l;
    l = word[5:0];
    if (word[11:6] != ~l || word[17:12] != l) return -1;
    if (word[18] != ^l || word[19] != !(^l)) return -1;
    if (int'(l) >= PHYS_LANES) return -1;
    return int'(l);
  endfunction

  // Labels of the physical lanes under a repair value
  function automatic house_labels_t house_map(bit [31:0] repair);
    house_labels_t labels;
    bit failed[64];
    int logical, spare;
    foreach (failed[i]) failed[i] = 0;
    for (int j = 0; j < SPARE_LANES; j++) if (repair[8*j+7]) failed[repair[8*j+:6]] = 1;
    logical = 0;
    spare   = HOUSE_FRAMING + 1;
    for (int p = 0; p < PHYS_LANES; p++) begin
      if (!failed[p] && logical <= HOUSE_FRAMING) begin
        labels[p] = 6'(logical);
        logical++;
      end else begin
        labels[p] = 6'(spare);
        spare++;
      end
    end
    return labels;
  endfunction

  function automatic bit house_repair_ok(bit [31:0] repair);
    for (int j = 0; j < SPARE_LANES; j++) begin
      if (!repair[8*j+7]) continue;
      if (int'(repair[8*j+:6]) >= PHYS_LANES) return 0;
      for (int k = 0; k < j; k++) if (repair[8*k+7] && repair[8*k+:6] == repair[8*j+:6]) return 0;
    end
    return 1;
  endfunction

  function automatic bit [31:0] house_repair_mask();
    bit [31:0] mask;
    mask = '0;
    for (int j = 0; j < SPARE_LANES; j++) mask[8*j+:8] = 8'hBF;
    return mask;
  endfunction

  function automatic bit [9:0] house_prbs(ref bit [22:0] state);
    bit [9:0] word;
    for (int i = 0; i < 10; i++) begin
      word[i] = state[22] ^ state[17];
      state   = {state[21:0], word[i]};
    end
    return word;
  endfunction

  function automatic bit [31:0] house_merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] value;
    value = old;
    for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    return value;
  endfunction

  typedef struct {
    longint beat0;
    house_labels_t labels;
    bit labels_ok;
    int kinds;
  } house_period_t;

  typedef struct {
    longint setup;
    longint done;
    int waits;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
    bit [31:0] rdata;
    bit slverr;
  } house_apb_t;

  typedef struct {
    longint cycle;
    bit soc;
    mask_t erase;
    beat_t data;
  } house_rx_t;

  typedef struct {
    longint cycle;
    bit soc;
    beat_t data;
  } house_take_t;

  //--------------------------------------------------------------------
  // Watcher of one end: counts its clk cycles and decodes its transmit
  // line, its APB transfers and its receive beats, all in one process so
  // that every record uses the same cycle numbers
  //--------------------------------------------------------------------
  // Cycle numbers: cyc counts the rising edges of the end's clk, and a
  // value of cycle n is the one sampled at the edge that ends it. reset_end
  // is the first edge that samples rst_n high, so the first cycle after a
  // reset is sampled at reset_end + 1.
  class house_watch;
    string name;
    virtual acf_lane_if vif;
    longint cyc;
    longint reset_end;
    bit in_reset;

    // Transmit line
    line_t previous;
    bit previous_ok;
    int pos;
    house_labels_t labels;
    bit labels_ok;
    bit [22:0] prbs[PHYS_LANES];
    house_period_t periods[$];
    house_take_t takes[$];
    bit keep_sent;
    house_take_t sent[$];
    longint line_errors;
    longint beats_checked;
    longint first_marker;
    line_t previous_label_low;
    bit start_fault;

    // APB
    longint setup_at;
    bit in_access;
    int waits;
    house_apb_t transfers[$];

    // Receive output
    bit keep_rx;
    house_rx_t rx[$];
    longint rx_count;
    longint rx_erased;

    function new(string name, virtual acf_lane_if vif);
      this.name = name;
      this.vif = vif;
      cyc = 0;
      reset_end = -1;
      in_reset = 1;
      previous_ok = 0;
      pos = -1;
      labels_ok = 0;
      line_errors = 0;
      beats_checked = 0;
      first_marker = -1;
      start_fault = 0;
      in_access = 0;
      keep_rx = 0;
      keep_sent = 0;
      rx_count = 0;
      rx_erased = 0;
    endfunction

    function void fault(string msg);
      line_errors++;
      acf_lane_log::error($sformatf("%s line, cycle %0d: %s", name, cyc, msg));
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        cyc++;
        sample ();
      end
    endtask

    function void sample ();
      bit rst;
      rst = (vif.rst_n === 1'b1);

      // Reset
      if (!rst) begin
        if (vif.phy_tx_data !== '0) fault("phy_tx_data not zero in reset");
        in_reset = 1;
        previous_ok = 0;
        pos = -1;
        labels_ok = 0;
        takes.delete();
        in_access = 0;
        return;
      end
      if (in_reset) begin
        in_reset = 0;
        reset_end = cyc;
        first_marker = -1;
        start_fault = 0;
      end

      // Beats taken
      if (vif.tx_in_valid === 1'b1 && vif.tx_in_ready === 1'b1) begin
        house_take_t t;
        t.cycle = cyc;
        t.soc   = vif.tx_in_soc;
        t.data  = vif.tx_in_data;
        takes.push_back(t);
        if (keep_sent) sent.push_back(t);
      end

      // Line, one cycle behind so that sync beat 1 confirms beat 0
      if (previous_ok) line_step(previous, vif.phy_tx_data);
      previous = vif.phy_tx_data;
      previous_ok = 1;

      // APB
      if (vif.psel === 1'b1 && vif.penable !== 1'b1) begin
        setup_at = cyc;
        in_access = 1;
        waits = 0;
      end else if (in_access && vif.psel === 1'b1 && vif.penable === 1'b1) begin
        if (vif.pready === 1'b1) begin
          house_apb_t a;
          a.setup  = setup_at;
          a.done   = cyc;
          a.waits  = waits;
          a.write  = vif.pwrite;
          a.addr   = vif.paddr;
          a.wdata  = vif.pwdata;
          a.strb   = vif.pstrb;
          a.rdata  = vif.prdata;
          a.slverr = (vif.pslverr === 1'b1);
          transfers.push_back(a);
          if (transfers.size() > 64) void'(transfers.pop_front());
          in_access = 0;
        end else waits++;
      end

      // Receive output
      if (vif.rx_out_valid === 1'b1) begin
        rx_count++;
        rx_erased += $countones(vif.rx_out_erase);
        if (keep_rx) begin
          house_rx_t b;
          b.cycle = cyc;
          b.soc   = vif.rx_out_soc;
          b.erase = vif.rx_out_erase;
          b.data  = vif.rx_out_data;
          rx.push_back(b);
        end
      end
    endfunction

    // Word of the previous cycle (c = cyc - 1), knowing the current one
    function void line_step(line_t word, line_t next);
      longint c;
      bit sync0, sync1;
      c = cyc - 1;
      sync0 = 1;
      sync1 = 1;
      for (int p = 0; p < PHYS_LANES; p++) begin
        if (word[10*p+:10] != HOUSE_SYNC_LOW) sync0 = 0;
        if (next[10*p+:10] != HOUSE_SYNC_HIGH) sync1 = 0;
      end

      if (sync0 && sync1) begin
        house_period_t period;
        if (pos >= 0 && pos != AM_PERIOD - 1)
          fault($sformatf("marker after %0d beats of a period", pos + 1));
        if (pos < 0 && first_marker < 0) begin
          first_marker = c;
          if (reset_end >= 0 && c != reset_end + 4 && !start_fault) begin
            start_fault = 1;
            fault($sformatf("first marker in cycle %0d after reset, not the fourth", c - reset_end
                  ));
          end
        end
        pos = 0;
        period.beat0 = c;
        period.labels = '0;
        period.labels_ok = 0;
        period.kinds = 0;
        periods.push_back(period);
        if (periods.size() > 256) void'(periods.pop_front());
        return;
      end
      if (pos < 0) begin
        if (reset_end >= 0 && c >= reset_end + 4 && !start_fault) begin
          start_fault = 1;
          fault("no marker in the fourth cycle after reset");
        end
        return;
      end
      pos++;
      if (pos >= AM_PERIOD) begin
        fault("marker missing");
        pos = -1;
        return;
      end

      case (pos)
        1: begin
          for (int p = 0; p < PHYS_LANES; p++)
          if (word[10*p+:10] != HOUSE_SYNC_HIGH) fault("sync beat 1 differs");
        end
        2: ;
        3: labels_of(previous_label_low, word);
        default: beat(c, word);
      endcase
      if (pos == 2) previous_label_low = word;
    endfunction

    function void labels_of(line_t low, line_t high);
      bit seen[64];
      foreach (seen[i]) seen[i] = 0;
      labels_ok = 1;
      for (int p = 0; p < PHYS_LANES; p++) begin
        int l;
        l = house_label({high[10*p+:10], low[10*p+:10]});
        if (l < 0 || seen[l]) begin
          fault($sformatf(
                "lane %0d label word 0x%05h fails or repeats", p, {high[10*p+:10], low[10*p+:10]}));
          labels_ok = 0;
          l = 0;
        end else seen[l] = 1;
        labels[p] = 6'(l);
        prbs[p]   = {1'b1, 6'(l), 16'hACF1};
      end
      periods[$].labels = labels;
      periods[$].labels_ok = labels_ok;
    endfunction

    // A non-marker beat against the line format and the beat taken two
    // cycles before
    function void beat(longint c, line_t word);
      int framing, kind;
      bit have;
      house_take_t t;
      bit [9:0] expected[PHYS_LANES];
      if (!labels_ok) return;
      framing = -1;
      for (int p = 0; p < PHYS_LANES; p++) begin
        expected[p] = house_prbs(prbs[p]);
        if (labels[p] == HOUSE_FRAMING) framing = p;
      end
      while (takes.size() > 0 && takes[0].cycle < c - TX_LATENCY) begin
        fault($sformatf("beat taken in cycle %0d never reached the line", takes[0].cycle));
        void'(takes.pop_front());
      end
      have = (takes.size() > 0 && takes[0].cycle == c - TX_LATENCY);
      if (have) t = takes.pop_front();

      case (word[10*framing+:10])
        HOUSE_TRAIN: kind = KIND_TRAIN;
        HOUSE_IDLE:  kind = KIND_IDLE;
        HOUSE_DATA:  kind = KIND_DATA;
        HOUSE_SOC:   kind = KIND_SOC;
        default: begin
          fault($sformatf("framing word 0x%03h", word[10*framing+:10]));
          kind = 0;
        end
      endcase
      periods[$].kinds |= kind;
      if (have && !(kind == (t.soc ? KIND_SOC : KIND_DATA)))
        fault($sformatf("beat taken in cycle %0d left as framing kind %0d", t.cycle, kind));
      if (!have && (kind == KIND_DATA || kind == KIND_SOC)) fault("data beat that was never taken");

      for (int p = 0; p < PHYS_LANES; p++) begin
        int l;
        l = int'(labels[p]);
        if (l == HOUSE_FRAMING) continue;
        if (l < HOUSE_FRAMING && have) begin
          if (word[10*p+:10] != t.data[10*l+:10])
            fault($sformatf("lane %0d does not carry symbol %0d", p, l));
        end else if (word[10*p+:10] != expected[p]) begin
          fault($sformatf(
                "lane %0d (label %0d) 0x%03h, PRBS 0x%03h", p, l, word[10*p+:10], expected[p]));
        end
      end
      beats_checked++;
    endfunction

    // Marker periods whose beat 0 lies in [from, to]
    function void periods_between(longint from, longint to, ref house_period_t found[$]);
      found.delete();
      foreach (periods[i])
      if (periods[i].beat0 >= from && periods[i].beat0 <= to) found.push_back(periods[i]);
    endfunction

    // Beat 0 of the first marker at or after cycle c, predicted from the
    // last one seen
    function longint marker_from(longint c);
      longint m;
      if (periods.size() == 0) return -1;
      m = periods[$].beat0;
      while (m < c) m += AM_PERIOD;
      return m;
    endfunction

    function house_apb_t last_transfer();
      return transfers[$];
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Base of the housekeeping tests
  //--------------------------------------------------------------------
  class house_test extends acf_lane_test;
    house_watch watch[2];
    longint offset[2];

    function new(acf_lane_env env, string name);
      super.new(env, name);
      watch[END_A] = new("A", env.vif[END_A]);
      watch[END_B] = new("B", env.vif[END_B]);
    endfunction

    // The channel counts the far end's words in env.cycle; offset turns a
    // watcher cycle into that count
    task start_watch();
      fork
        watch[END_A].run();
        watch[END_B].run();
      join_none
      for (int e = 0; e < 2; e++) begin
        @(posedge env.vif[e].clk);
        #(env.vif[e].clk_period / 4.0);
        offset[e] = watch[e].cyc - env.cycle[e];
      end
    endtask

    // Word index of direction d at position pos of a marker period, at
    // least `ahead` cycles from now, from the markers decoded on the line
    function longint far_cycle_at(int d, int pos, int ahead);
      longint m;
      m = watch[d].marker_from(watch[d].cyc + ahead - pos);
      check(m >= 0, "no marker decoded yet on the line");
      return m + pos - offset[d];
    endfunction

    // One APB transfer driven here, so that its cycles are known. With
    // at_cycle >= 0 the setup phase falls in that cycle of the watcher.
    task access (int e, bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output house_apb_t result, input longint at_cycle = -1, input int idle = 0);
      virtual acf_lane_if v;
      int waits;
      v = env.vif[e];
      while (env.apb[e].busy) @(negedge v.clk);
      env.apb[e].busy = 1;
      @(negedge v.clk);
      repeat (idle) @(negedge v.clk);
      if (at_cycle >= 0) begin
        check(watch[e].cyc < at_cycle, $sformatf(
              "%s: access planned for cycle %0d is already past (%0d)",
              end_name(
                  e
              ),
              at_cycle,
              watch[e].cyc
              ));
        while (watch[e].cyc < at_cycle - 1) @(negedge v.clk);
      end
      v.psel = 1;
      v.penable = 0;
      v.pwrite = write;
      v.paddr = addr;
      v.pwdata = write ? wdata : env.rng.next();
      v.pstrb = write ? strb : 4'h0;
      v.pprot = 3'(env.rng.range(0, 7));
      @(negedge v.clk);
      v.penable = 1;
      waits = 0;
      forever begin
        @(posedge v.clk);
        if (v.pready === 1'b1) break;
        waits++;
        if (waits > 200) begin
          acf_lane_log::error($sformatf("%s: APB access to 0x%03h never completed", name, addr));
          break;
        end
      end
      @(negedge v.clk);
      env.apb[e].release_bus();
      env.apb[e].busy = 0;
      result = watch[e].last_transfer();
      check(result.done == watch[e].cyc && result.addr == addr && result.waits == waits, $sformatf(
            "%s: watcher missed the access to 0x%03h", end_name(e), addr));
    endtask

    // A clk-side register: one wait state, no error
    task write_reg(int e, bit [11:0] addr, bit [31:0] value, bit [3:0] strb = 4'hF,
                   input longint at_cycle = -1);
      house_apb_t a;
      access (e, 1, addr, value, strb, a, at_cycle);
      check(!a.slverr && a.waits == 1, $sformatf(
            "%s: write of 0x%03h: pslverr %0b after %0d wait states",
            end_name(
                e
            ),
            addr,
            a.slverr,
            a.waits
            ));
    endtask

    task read_reg(int e, bit [11:0] addr, output bit [31:0] value, input longint at_cycle = -1);
      house_apb_t a;
      access (e, 0, addr, 0, 0, a, at_cycle);
      check(!a.slverr && a.waits == 1, $sformatf(
            "%s: read of 0x%03h: pslverr %0b after %0d wait states",
            end_name(
                e
            ),
            addr,
            a.slverr,
            a.waits
            ));
      value = a.rdata;
    endtask

    task read_timed(int e, bit [11:0] addr, output house_apb_t a);
      access (e, 0, addr, 0, 0, a);
      check(!a.slverr && a.waits == 1, $sformatf(
            "%s: read of 0x%03h: pslverr %0b after %0d wait states",
            end_name(
                e
            ),
            addr,
            a.slverr,
            a.waits
            ));
    endtask

    // A register of the receive half: waits for its answer
    task read_phy(int e, bit [11:0] addr, output bit [31:0] value);
      house_apb_t a;
      access (e, 0, addr, 0, 0, a);
      check(!a.slverr && a.waits >= 1 && a.waits < 64, $sformatf(
            "%s: read of 0x%03h: pslverr %0b after %0d wait states",
            end_name(
                e
            ),
            addr,
            a.slverr,
            a.waits
            ));
      value = a.rdata;
    endtask

    task read_lane_reg(int e, int lane, bit [11:0] addr, output bit [31:0] value);
      write_reg(e, REG_LANE_SEL, lane);
      read_phy(e, addr, value);
    endtask

    task expect_reg(int e, bit [11:0] addr, bit [31:0] value, bit [31:0] mask, string what);
      bit [31:0] seen;
      read_reg(e, addr, seen);
      check(
          (seen & mask) == (value & mask), $sformatf(
          "%s: %s reads 0x%08h, expected 0x%08h under 0x%08h", end_name(e), what, seen, value, mask
          ));
    endtask

    task clear_causes(int e);
      write_reg(e, REG_CAUSE, 32'h3F);
    endtask

    // Channel settings of a direction back to a clean line
    function void heal(int d);
      env.channel[d].clear_faults();
      for (int r = 0; r < PHYS_LANES; r++) env.channel[d].set_source(r, r);
    endfunction

    task both_aligned();
      fork
        env.wait_aligned(END_A);
        env.wait_aligned(END_B);
      join
    endtask
  endclass

  //--------------------------------------------------------------------
  // ERASE written in mid-traffic
  //--------------------------------------------------------------------
  class test_erase extends house_test;
    function new(acf_lane_env env);
      super.new(env, "lane_erase");
    endfunction

    // Beats of one end around one write: the old mask up to the write, then
    // old or new, then from the bound on the new mask only
    function void judge(int e, longint first, longint last, longint horizon, mask_t old_mask,
                        mask_t new_mask);
      bit switched;
      int early, late, between;
      switched = 0;
      early = 0;
      late = 0;
      between = 0;
      while (watch[e].rx.size() > 0 && watch[e].rx[0].cycle < horizon) begin
        house_rx_t b;
        b = watch[e].rx.pop_front();
        if (b.cycle <= first) begin
          early++;
          check(b.erase == old_mask, $sformatf(
                "%s: beat of cycle %0d before the write (%0d) has erase 0x%08h, ERASE was 0x%08h",
                end_name(
                    e
                ),
                b.cycle,
                first,
                b.erase,
                old_mask
                ));
        end else if (b.cycle < last + ERASE_SETTLE) begin
          between++;
          if (b.erase == new_mask) switched = 1;
          else
            check(!switched && b.erase == old_mask, $sformatf(
                  "%s: beat of cycle %0d has erase 0x%08h between masks 0x%08h and 0x%08h%s",
                  end_name(
                      e
                  ),
                  b.cycle,
                  b.erase,
                  old_mask,
                  new_mask,
                  switched ? " after the new one" : ""
                  ));
        end else begin
          late++;
          check(b.erase == new_mask, $sformatf(
                "%s: beat of cycle %0d, %0d cycles after the write, has erase 0x%08h, ERASE is 0x%08h",
                end_name(
                    e
                ),
                b.cycle,
                b.cycle - last,
                b.erase,
                new_mask
                ));
        end
      end
      check(late > 0, $sformatf("%s: no beat after the ERASE bound to judge", end_name(e)));
      $display("%s: ERASE 0x%08h to 0x%08h: %0d beats before, %0d within %0d cycles, %0d after",
               end_name(e), old_mask, new_mask, early, between, ERASE_SETTLE, late);
    endfunction

    task rounds(int e, int count);
      mask_t old_mask;
      old_mask = '0;
      for (int k = 0; k < count; k++) begin
        mask_t new_mask;
        house_apb_t a;
        case (k % 5)
          0: new_mask = env.rng.next();
          1: new_mask = '1;
          2: new_mask = '0;
          3: new_mask = mask_t'(1) << env.rng.range(0, DATA_LANES - 1);
          default: new_mask = env.rng.next() & env.rng.next();
        endcase
        env.wait_cycles(e, env.rng.range(5, 60));
        access (e, 1, REG_ERASE, new_mask, 4'hF, a);
        check(!a.slverr && a.waits == 1, "ERASE write ended with an error or wait states");
        env.wait_cycles(e, ERASE_SETTLE + env.rng.range(20, 120));
        judge(e, a.setup, a.done, watch[e].cyc - 16, old_mask, new_mask);
        old_mask = new_mask;
      end
    endtask

    virtual task run();
      start_watch();
      env.bring_up(1);
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = (e == END_A) ? 0 : 15;
        env.start_traffic(e);
      end
      env.wait_cycles(END_A, 100);
      watch[END_A].rx.delete();
      watch[END_B].rx.delete();
      watch[END_A].keep_rx = 1;
      watch[END_B].keep_rx = 1;
      fork
        rounds(END_A, 15);
        rounds(END_B, 15);
      join
      watch[END_A].keep_rx = 0;
      watch[END_B].keep_rx = 0;
      env.finish();
      for (int d = 0; d < 2; d++)
        check(
            env.scoreboard[d].lost == 0 && env.scoreboard[d].unexpected == 0 &&
              env.scoreboard[d].changed_symbols == 0,
            $sformatf("%s: beats lost, unexpected or changed", env.scoreboard[d].name));
    endtask
  endclass

  //--------------------------------------------------------------------
  // Common steps of the mode and map tests
  //--------------------------------------------------------------------
  class house_change_test extends house_test;
    bit [31:0] ctrl  [2];
    bit [31:0] repair[2];

    function new(acf_lane_env env, string name);
      super.new(env, name);
      ctrl   = '{0, 0};
      repair = '{0, 0};
    endfunction

    // Mode and labels in force in the period whose beat 0 is m
    function bit period_at(int e, longint m, output house_period_t p);
      foreach (watch[e].periods[i])
      if (watch[e].periods[i].beat0 == m) begin
        p = watch[e].periods[i];
        return 1;
      end
      return 0;
    endfunction

    // The period of beat 0 m carries the given mode and map
    function void expect_period(int e, longint m, bit active, bit [31:0] map, string what);
      house_period_t p;
      house_labels_t want;
      bit ok;
      want = house_map(map);
      ok   = period_at(e, m, p);
      check(ok, $sformatf("%s: %s: no marker at cycle %0d", end_name(e), what, m));
      if (!ok) return;
      check(p.labels_ok && p.labels == want, $sformatf(
            "%s: %s: marker of cycle %0d carries other labels than REPAIR 0x%08h gives",
            end_name(
                e
            ),
            what,
            m,
            map
            ));
      if (active)
        check(p.kinds != 0 && (p.kinds & KIND_TRAIN) == 0, $sformatf(
              "%s: %s: period of cycle %0d has framing kinds 0x%0h, expected ACTIVE",
              end_name(
                  e
              ),
              what,
              m,
              p.kinds
              ));
      else
        check(p.kinds == KIND_TRAIN, $sformatf(
              "%s: %s: period of cycle %0d has framing kinds 0x%0h, expected TRAIN",
              end_name(
                  e
              ),
              what,
              m,
              p.kinds
              ));
    endfunction

    // STATUS read over and over until the marker after m; TX_PENDING high
    // before beat 0 and low after it, TX_MODE the mode in force
    task poll_status(int e, longint m, bit old_active, bit new_active, bit pending);
      int early_reads, late_reads;
      early_reads = 0;
      late_reads  = 0;
      while (watch[e].cyc < m + 8) begin
        house_apb_t a;
        longint at;
        read_timed(e, REG_STATUS, a);
        at = a.setup + 1;
        if (at < m) begin
          early_reads++;
          check(a.rdata[3] == pending && a.rdata[4] == old_active, $sformatf(
                "%s: STATUS 0x%02h in cycle %0d, %0d before the marker; TX_PENDING %0b TX_MODE %0b expected",
                end_name(
                    e
                ),
                a.rdata,
                at,
                m - at,
                pending,
                old_active
                ));
        end else if (at > m) begin
          late_reads++;
          check(a.rdata[3] == 0 && a.rdata[4] == new_active, $sformatf(
                "%s: STATUS 0x%02h in cycle %0d, %0d after the marker; TX_MODE %0b expected",
                end_name(
                    e
                ),
                a.rdata,
                at,
                at - m,
                new_active
                ));
        end
      end
      check(late_reads > 0 && early_reads > 0, "no STATUS read before or after the marker");
    endtask

    // A write whose last cycle lies `offset` cycles from the beat 0 of a
    // marker at least `ahead` cycles away; returns the marker in force
    task timed_write(int e, bit [11:0] addr, bit [31:0] value, int offset, output longint last,
                     output longint takes, input int ahead = 8);
      longint m;
      house_apb_t a;
      m = watch[e].marker_from(watch[e].cyc + ahead - offset);
      access (e, 1, addr, value, 4'hF, a, m + offset - 2);
      check(!a.slverr && a.waits == 1, $sformatf(
            "%s: write of 0x%03h: pslverr %0b after %0d wait states",
            end_name(
                e
            ),
            addr,
            a.slverr,
            a.waits
            ));
      last = a.done;
      check(last == m + offset, $sformatf(
            "%s: write ended in cycle %0d, planned %0d", end_name(e), last, m + offset));
      takes = watch[e].marker_from(last + 4);
    endtask

    task wait_until(int e, longint c);
      while (watch[e].cyc < c) @(posedge env.vif[e].clk);
    endtask
  endclass

  //--------------------------------------------------------------------
  // CTRL.TX_ACTIVE changes at markers
  //--------------------------------------------------------------------
  class test_mode_change extends house_change_test;
    function new(acf_lane_env env);
      super.new(env, "lane_mode_change");
    endfunction

    // One change of mode with its write `offset` cycles from a marker
    task change(int e, bit active, int offset);
      longint last, m;
      bit old_active;
      old_active = ctrl[e][0];
      ctrl[e][0] = active;
      timed_write(e, REG_CTRL, ctrl[e], offset, last, m);
      poll_status(e, m, old_active, active, old_active != active);
      wait_until(e, m + 2 * AM_PERIOD + 4);
      expect_period(e, m - AM_PERIOD, old_active, repair[e], $sformatf(
                    "mode %0b written %0d cycles from a marker, period before", active, offset));
      expect_period(e, m, active, repair[e], $sformatf(
                    "mode %0b written %0d cycles from a marker", active, offset));
      expect_period(e, m + AM_PERIOD, active, repair[e], "period after");
    endtask

    task end_rounds(int e);
      // Writes at every phase around a marker
      for (int offset = -8; offset <= 5; offset++) change(e, !ctrl[e][0], offset);

      // Random phases, traffic on and off
      for (int k = 0; k < 6; k++) begin
        if (k == 3) env.stop_traffic(e);
        change(e, !ctrl[e][0], env.rng.range(-AM_PERIOD + 20, 20));
      end

      // The same value again changes nothing
      change(e, ctrl[e][0], env.rng.range(-20, 20));

      // Two writes before one marker, the last wins
      begin
        longint last, m, last2, m2;
        bit was;
        was = ctrl[e][0];
        ctrl[e][0] = !was;
        timed_write(e, REG_CTRL, ctrl[e], -20, last, m);
        ctrl[e][0] = was;
        timed_write(e, REG_CTRL, ctrl[e], -8, last2, m2, 0);
        check(m2 == m, "two writes did not fall before one marker");
        wait_until(e, m + 2 * AM_PERIOD + 4);
        expect_period(e, m, was, repair[e], "mode written twice before a marker");
        expect_period(e, m + AM_PERIOD, was, repair[e], "period after two writes");
      end
      env.start_traffic(e);
    endtask

    virtual task run();
      start_watch();
      env.reset_both();
      both_aligned();
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = 20;
        env.start_traffic(e);
      end
      end_rounds(END_A);
      end_rounds(END_B);

      // Both ends ACTIVE for a last stretch of traffic
      for (int e = 0; e < 2; e++)
        if (!ctrl[e][0]) begin
          ctrl[e][0] = 1;
          env.set_tx_mode(e, 1);
        end
      both_aligned();
      env.wait_cycles(END_A, 4 * AM_PERIOD);
      env.finish();
      for (int e = 0; e < 2; e++)
        check(watch[e].beats_checked > 10 * AM_PERIOD, $sformatf(
              "%s: only %0d beats of the line decoded", end_name(e), watch[e].beats_checked));
    endtask
  endclass

  //--------------------------------------------------------------------
  // REPAIR changes at markers, and the writes that are refused
  //--------------------------------------------------------------------
  class test_repair_change extends house_change_test;
    function new(acf_lane_env env);
      super.new(env, "lane_repair_change");
    endfunction

    function bit [31:0] random_repair();
      bit [31:0] value;
      int count;
      value = '0;
      count = env.rng.range(0, SPARE_LANES);
      for (int j = 0; j < count; j++) begin
        int lane;
        do
        lane = env.rng.chance(30) ? env.rng.range(30, PHYS_LANES - 1) :
            env.rng.range(0, PHYS_LANES - 1);
        while (j > 0 && value[7] && int'(value[5:0]) == lane);
        value[8*j+:8] = {2'b10, 6'(lane)};
      end
      // A disabled field may hold any lane number
      if (count < SPARE_LANES && env.rng.chance(50))
        value[8*(SPARE_LANES-1)+:8] = {2'b00, 6'(env.rng.range(0, 63))};
      return value;
    endfunction

    // A legal map written `offset` cycles from a marker
    task change(int e, bit [31:0] value, int offset);
      longint last, m;
      bit [31:0] old;
      old = repair[e];
      check(house_repair_ok(value), "test drew an illegal repair value");
      timed_write(e, REG_REPAIR, value, offset, last, m);
      repair[e] = value & house_repair_mask();
      // A new value with the same map leaves TX_PENDING open
      if (repair[e] == old || house_map(repair[e]) != house_map(old))
        poll_status(e, m, ctrl[e][0], ctrl[e][0], (repair[e] != old));
      wait_until(e, m + AM_PERIOD + 4);
      expect_period(e, m - AM_PERIOD, ctrl[e][0], old, $sformatf(
                    "REPAIR 0x%04h written %0d cycles from a marker, period before", value, offset
                    ));
      expect_period(e, m, ctrl[e][0], repair[e], $sformatf(
                    "REPAIR 0x%04h written %0d cycles from a marker", value, offset));
      expect_reg(e, REG_REPAIR, repair[e], '1, "REPAIR");
    endtask

    // A write that must be refused: REPAIR and the map unchanged,
    // CONFIG_ERR set and no change pending
    task refused(int e, bit [31:0] value, string why);
      longint last, m;
      bit [31:0] status;
      clear_causes(e);
      expect_reg(e, REG_CAUSE, 0, CAUSE_CONFIG_ERR, "CAUSE before a refused write");
      timed_write(e, REG_REPAIR, value, -30, last, m);
      expect_reg(e, REG_REPAIR, repair[e], '1, {"REPAIR after ", why});
      expect_reg(e, REG_CAUSE, CAUSE_CONFIG_ERR, CAUSE_CONFIG_ERR, {"CONFIG_ERR after ", why});
      read_reg(e, REG_STATUS, status);
      check(status[3] == 0, $sformatf("%s: TX_PENDING after %s", end_name(e), why));
      wait_until(e, m + 2 * AM_PERIOD + 4);
      expect_period(e, m, ctrl[e][0], repair[e], {"marker after ", why});
      expect_period(e, m + AM_PERIOD, ctrl[e][0], repair[e], {"second marker after ", why});
      clear_causes(e);
    endtask

    task end_rounds(int e);
      // Legal maps at every phase around a marker, then at random phases
      for (int offset = -7; offset <= 4; offset++) change(e, random_repair(), offset);
      for (int k = 0; k < 8; k++) change(e, random_repair(), env.rng.range(-AM_PERIOD + 20, 20));

      // The framing lane and both spares named
      change(e, {16'd0, 8'h80 | 8'(PHYS_LANES - 1), 8'h80 | 8'(HOUSE_FRAMING)}, -10);
      change(e, {16'd0, 8'h80 | 8'd0, 8'h80 | 8'(PHYS_LANES - 2)}, -10);

      // Two maps before one marker, the last wins
      begin
        longint last, m, last2, m2;
        bit [31:0] first, second;
        first  = random_repair();
        second = random_repair();
        timed_write(e, REG_REPAIR, first, -24, last, m);
        timed_write(e, REG_REPAIR, second, -8, last2, m2, 0);
        check(m2 == m, "two writes did not fall before one marker");
        repair[e] = second & house_repair_mask();
        wait_until(e, m + AM_PERIOD + 4);
        expect_period(e, m, ctrl[e][0], repair[e], "REPAIR written twice before a marker");
      end

      // Refused writes in TRAIN
      refused(e, {16'd0, 8'h80 | 8'd7, 8'h80 | 8'd7}, "a lane named twice");
      refused(e, {16'd0, 8'h00, 8'h80 | 8'(PHYS_LANES)}, "lane PHYS_LANES named");
      refused(e, {16'd0, 8'h80 | 8'd63, 8'h80 | 8'd3}, "lane 63 named");

      // A map and ACTIVE before one marker, applied together
      begin
        longint last, m, last2, m2;
        bit [31:0] value;
        bit [31:0] old;
        old   = repair[e];
        value = {16'd0, 8'h80 | 8'(env.rng.range(0, 15)), 8'h80 | 8'(env.rng.range(16, 31))};
        timed_write(e, REG_REPAIR, value, -26, last, m);
        ctrl[e][0] = 1;
        timed_write(e, REG_CTRL, ctrl[e], -10, last2, m2, 0);
        check(m2 == m, "the two writes did not fall before one marker");
        repair[e] = value;
        wait_until(e, m + AM_PERIOD + 4);
        expect_period(e, m - AM_PERIOD, 0, old, "period before REPAIR and ACTIVE");
        expect_period(e, m, 1, value, "REPAIR and ACTIVE written before one marker");
      end

      // Refused in ACTIVE, even a legal value
      refused(e, '0, "a write while TX_ACTIVE is 1");
      refused(e, {16'd0, 8'h00, 8'h80 | 8'd5}, "a legal map while TX_ACTIVE is 1");

      // Back to TRAIN: a map written before the marker that ends ACTIVE is
      // refused, because ACTIVE is still in force, and taken once TRAIN is
      begin
        longint last, m, last2, m2;
        bit [31:0] value;
        value = {16'd0, 8'h00, 8'h80 | 8'd20};
        ctrl[e][0] = 0;
        clear_causes(e);
        timed_write(e, REG_CTRL, ctrl[e], -26, last, m);
        timed_write(e, REG_REPAIR, value, -10, last2, m2, 0);
        check(m2 == m, "the two writes did not fall before one marker");
        wait_until(e, m + AM_PERIOD + 4);
        expect_period(e, m, 0, repair[e], "TRAIN written and REPAIR refused before one marker");
        expect_reg(e, REG_REPAIR, repair[e], '1, "REPAIR after a write while ACTIVE was in force");
        expect_reg(e, REG_CAUSE, CAUSE_CONFIG_ERR, CAUSE_CONFIG_ERR,
                   "CONFIG_ERR after a write while ACTIVE was in force");
        clear_causes(e);
        change(e, value, -10);
        expect_reg(e, REG_CAUSE, 0, CAUSE_CONFIG_ERR, "CONFIG_ERR after legal writes");
      end
    endtask

    virtual task run();
      start_watch();
      env.reset_both();
      both_aligned();
      for (int e = 0; e < 2; e++) begin
        env.traffic[e].gap_percent = 20;
        env.start_traffic(e);
      end
      end_rounds(END_A);
      end_rounds(END_B);

      // Traffic with a map in force on each side
      for (int e = 0; e < 2; e++) env.set_repair(e, 0);
      for (int e = 0; e < 2; e++) begin
        bit [31:0] value;
        value = {16'd0, 8'h80 | 8'(env.rng.range(17, 34)), 8'h80 | 8'(env.rng.range(0, 16))};
        env.set_repair(e, value);
        repair[e] = value;
      end
      fork
        env.restart_rx(END_A);
        env.restart_rx(END_B);
      join
      both_aligned();
      for (int e = 0; e < 2; e++) begin
        ctrl[e][0] = 1;
        env.set_tx_mode(e, 1);
      end
      env.wait_cycles(END_A, 6 * AM_PERIOD);
      env.finish();
      for (int e = 0; e < 2; e++)
        check(watch[e].beats_checked > 10 * AM_PERIOD, $sformatf(
              "%s: only %0d beats of the line decoded", end_name(e), watch[e].beats_checked));
    endtask
  endclass

  task automatic run_config_test(input string name, input acf_lane_env env, output bit known);
    acf_lane_test test;
    test_erase erase;
    test_mode_change mode_change;
    test_repair_change repair_change;
    known = 1;
    case (name)
      "lane_erase": begin
        erase = new(env);
        test  = erase;
      end
      "lane_mode_change": begin
        mode_change = new(env);
        test = mode_change;
      end
      "lane_repair_change": begin
        repair_change = new(env);
        test = repair_change;
      end
      default: known = 0;
    endcase
    if (known) test.run();
  endtask

endpackage

`endif
