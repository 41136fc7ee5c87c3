// Lane testbench: channel, traffic, APB, monitors and the environment

package acf_lane_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_lane_model_pkg::*;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_PARAMS = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_CAUSE = 12'h010;
  localparam bit [11:0] REG_IRQ_EN = 12'h014;
  localparam bit [11:0] REG_REPAIR = 12'h018;
  localparam bit [11:0] REG_THRESH = 12'h01C;
  localparam bit [11:0] REG_ERASE = 12'h020;
  localparam bit [11:0] REG_LANE_SEL = 12'h024;
  localparam bit [11:0] REG_LANE_STATE = 12'h028;
  localparam bit [11:0] REG_LANE_PRBS_ERRS = 12'h02C;
  localparam bit [11:0] REG_LANE_BAD_MARKERS = 12'h030;
  localparam bit [11:0] REG_LANE_LOSSES = 12'h034;
  localparam bit [11:0] REG_BEATS = 12'h040;
  localparam bit [11:0] REG_ERASED = 12'h048;
  localparam bit [11:0] REG_UNDECODABLE = 12'h050;
  localparam bit [11:0] REG_NO_FRAMING = 12'h058;
  localparam bit [11:0] REG_OVERFLOWS = 12'h060;

  localparam bit [31:0] ID_VALUE = 32'hACF2_0001;

  // Register fields
  localparam bit [31:0] CTRL_TX_ACTIVE = 32'h1;
  localparam bit [31:0] CTRL_RX_RESTART = 32'h2;
  localparam bit [31:0] CTRL_CLEAR = 32'h4;
  localparam bit [31:0] STATUS_RX_RESET = 32'h01;
  localparam bit [31:0] STATUS_ALIGNED = 32'h02;
  localparam bit [31:0] STATUS_FRAMING_UP = 32'h04;
  localparam bit [31:0] STATUS_TX_PENDING = 32'h08;
  localparam bit [31:0] STATUS_TX_MODE = 32'h10;
  localparam bit [31:0] STATUS_READ_BLOCKED = 32'h20;
  localparam bit [31:0] CAUSE_LANE_LOST = 32'h01;
  localparam bit [31:0] CAUSE_SKEW = 32'h02;
  localparam bit [31:0] CAUSE_CONFLICT = 32'h04;
  localparam bit [31:0] CAUSE_FRAMING_LOST = 32'h08;
  localparam bit [31:0] CAUSE_OVERFLOW = 32'h10;
  localparam bit [31:0] CAUSE_CONFIG_ERR = 32'h20;
  localparam bit [31:0] LANE_STATE_LOCKED = 32'h1;
  localparam bit [31:0] LANE_STATE_ALIGNED = 32'h2;
  localparam bit [31:0] LANE_STATE_OUT_OF_RANGE = 32'h4;

  // A beat leaving rx_out this many cycles after an ERASE write has the
  // new mask
  localparam int ERASE_SETTLE = 40;

  // Receive reset of the clk side, in rising clk edges: it enters at the
  // third or fourth edge after phy_rx_rst_n falls and leaves at the third or
  // fourth after it rises, or later. A low level held across three edges is
  // surely seen.
  localparam int RX_RESET_ENTRY = 4;
  localparam int RX_RESET_EXIT = 3;
  localparam int RX_RESET_SEEN = 3;

  localparam int END_A = 0;
  localparam int END_B = 1;

  function automatic string end_name(int e);
    return (e == END_A) ? "A" : "B";
  endfunction

  // Repair value naming up to SPARE_LANES lanes
  function automatic bit [31:0] repair_value(int lanes[$]);
    bit [31:0] value;
    value = '0;
    foreach (lanes[j]) value[8*j+:8] = {2'b10, 6'(lanes[j])};
    return value;
  endfunction

  //--------------------------------------------------------------------
  // Channel of one direction, bit by bit per physical lane. It runs in the
  // clock of the end that transmits. Receive lane r takes transmit lane
  // source[r], delayed by phase + skew[r] bits.
  //--------------------------------------------------------------------
  class acf_lane_channel;
    localparam int TX_RING = 1024;

    string name;
    virtual acf_lane_if src;
    virtual acf_lane_if dst;
    acf_lane_rng rng;
    acf_lane_line_record record;

    word_t tx_words[PHYS_LANES][TX_RING];
    longint cycle;

    int phase;
    int skew[PHYS_LANES];
    int source[PHYS_LANES];
    int mode[PHYS_LANES];
    int error_ppm[PHYS_LANES];
    longint next_error[PHYS_LANES];
    word_t chosen[longint];
    bit flagged[longint];
    int flag_ppm;

    // Receive words replaced outright, after mode and bit errors
    word_t forced[longint];

    line_t out_words[$];
    bit [PHYS_LANES-1:0] out_flags[$];
    longint out_j[$];

    longint random_flips;
    longint chosen_flips;
    longint flags_set;

    function new(string name, virtual acf_lane_if src, virtual acf_lane_if dst, acf_lane_rng rng);
      this.name = name;
      this.src = src;
      this.dst = dst;
      this.rng = rng;
      record = new(name);
      cycle = -1;
      phase = 0;
      flag_ppm = 0;
      random_flips = 0;
      chosen_flips = 0;
      flags_set = 0;
      for (int r = 0; r < PHYS_LANES; r++) begin
        skew[r] = 0;
        source[r] = r;
        mode[r] = CH_NORMAL;
        error_ppm[r] = 0;
        next_error[r] = NEVER;
      end
      update_record();
    endfunction

    function longint key(longint j, int lane);
      return j * 64 + lane;
    endfunction

    function int delay_of(int r);
      return phase + skew[r];
    endfunction

    function void update_record();
      for (int r = 0; r < PHYS_LANES; r++) begin
        record.delay[r]  = delay_of(r);
        record.source[r] = source[r];
        record.mode[r]   = mode[r];
      end
    endfunction

    // Next word index the channel will put out
    function longint now_j();
      return cycle + 1;
    endfunction

    //------------------------------------------------------------------
    // Settings; each one applies from the next word put out
    //------------------------------------------------------------------
    function void set_phase(int ui);
      phase = ui;
      for (int r = 0; r < PHYS_LANES; r++) record.add_fault(now_j(), r, FAULT_DELAY, delay_of(r));
      update_record();
    endfunction

    function void set_skew(int lane, int ui);
      if (skew[lane] == ui) return;
      skew[lane] = ui;
      record.add_fault(now_j(), lane, FAULT_DELAY, delay_of(lane));
      update_record();
    endfunction

    // A slip by bits (a whole word is 10) at once
    function void slip(int lane, int bits);
      set_skew(lane, skew[lane] + bits);
    endfunction

    function void set_source(int lane, int tx_lane);
      if (source[lane] == tx_lane) return;
      source[lane] = tx_lane;
      record.add_fault(now_j(), lane, FAULT_SOURCE, tx_lane);
      update_record();
    endfunction

    function void set_wiring(int map[PHYS_LANES]);
      for (int r = 0; r < PHYS_LANES; r++) set_source(r, map[r]);
    endfunction

    function void reverse();
      for (int r = 0; r < PHYS_LANES; r++) set_source(r, PHYS_LANES - 1 - r);
    endfunction

    function void shuffle();
      int map[PHYS_LANES];
      for (int r = 0; r < PHYS_LANES; r++) map[r] = r;
      rng.shuffle(map);
      set_wiring(map);
    endfunction

    function void set_mode(int lane, int value);
      if (mode[lane] == value) return;
      mode[lane] = value;
      record.add_fault(now_j(), lane, FAULT_MODE, value);
      update_record();
    endfunction

    function void set_error_rate(int lane, int ppm);
      error_ppm[lane]  = ppm;
      next_error[lane] = (ppm > 0) ? LANE_W * now_j() + rng.gap_ppm(ppm) : NEVER;
    endfunction

    function void set_error_rate_all(int ppm);
      for (int r = 0; r < PHYS_LANES; r++) set_error_rate(r, ppm);
    endfunction

    // Bits of receive word j of a lane to invert
    function void flip(int lane, longint j, word_t mask);
      longint k;
      k = key(j, lane);
      if (chosen.exists(k)) chosen[k] ^= mask;
      else chosen[k] = mask;
    endfunction

    // Bit b of the far end's word t as it arrives on a receive lane
    function void flip_tx(int lane, longint t, int b);
      longint index;
      index = LANE_W * t + b + delay_of(lane);
      flip(lane, index / LANE_W, word_t'(1) << (index % LANE_W));
    endfunction

    // Receive word j on which the far end's word t ends
    function longint j_of(int lane, longint t);
      return record.last_word(t, delay_of(lane));
    endfunction

    function void flag(int lane, longint j);
      flagged[key(j, lane)] = 1;
    endfunction

    // Receive word j of a lane replaced by a value
    function void force_word(int lane, longint j, word_t value);
      forced[key(j, lane)] = value;
    endfunction

    function void clear_faults();
      for (int r = 0; r < PHYS_LANES; r++) begin
        set_mode(r, CH_NORMAL);
        set_error_rate(r, 0);
      end
      flag_ppm = 0;
    endfunction

    //------------------------------------------------------------------
    // Far end's word t in, receive word t out
    //------------------------------------------------------------------
    function void sample (longint t, line_t tx_line);
      line_t rx_line;
      bit [PHYS_LANES-1:0] rx_flags;
      cycle = t;
      for (int p = 0; p < PHYS_LANES; p++) tx_words[p][int'(t%TX_RING)] = lane_word(tx_line, p);
      for (int r = 0; r < PHYS_LANES; r++) begin
        word_t  w;
        longint k;
        case (mode[r])
          CH_STUCK0: w = '0;
          CH_STUCK1: w = '1;
          CH_NOISE:  w = word_t'(rng.next());
          default:   w = tx_bits(source[r], LANE_W * t - delay_of(r));
        endcase
        while (next_error[r] < LANE_W * (t + 1)) begin
          if (next_error[r] >= LANE_W * t) begin
            w[int'(next_error[r]%LANE_W)] ^= 1'b1;
            random_flips++;
          end
          next_error[r] += 1 + rng.gap_ppm(error_ppm[r]);
        end
        k = key(t, r);
        if (chosen.exists(k)) begin
          w ^= chosen[k];
          chosen_flips += $countones(chosen[k]);
          record.bits_flipped += $countones(chosen[k]);
          chosen.delete(k);
        end
        if (forced.exists(k)) begin
          w = forced[k];
          forced.delete(k);
        end
        rx_line[LANE_W*r+:LANE_W] = w;
        rx_flags[r] = 0;
        if (flagged.exists(k)) begin
          rx_flags[r] = 1;
          flagged.delete(k);
        end
        if (flag_ppm > 0 && rng.chance_ppm(flag_ppm)) rx_flags[r] = 1;
        if (rx_flags[r]) flags_set++;
        record.words[r][int'(t%acf_lane_line_record::RING)] = w;
        record.flags[r][int'(t%acf_lane_line_record::RING)] = rx_flags[r];
      end
      record.last_j = t;
      out_words.push_back(rx_line);
      out_flags.push_back(rx_flags);
      out_j.push_back(t);
    endfunction

    // Bits [first, first + 9] of a transmit lane's stream
    function word_t tx_bits(int lane, longint first);
      longint a;
      int offset;
      word_t low, high;
      if (first < 0) first = first - (LANE_W - 1);
      a = first / LANE_W;
      if (first < 0) begin
        first  = first + (LANE_W - 1);
        offset = int'(first - a * LANE_W);
      end else offset = int'(first % LANE_W);
      low = (a >= 0 && a <= cycle && a > cycle - TX_RING) ? tx_words[lane][int'(a%TX_RING)] : '0;
      high = (a + 1 >= 0 && a + 1 <= cycle && a + 1 > cycle - TX_RING) ?
          tx_words[lane][int'((a+1)%TX_RING)] : '0;
      return word_t'({high, low} >> offset);
    endfunction

    // Drive the oldest word in the receiver's clock, half a cycle before it
    // samples
    function void drive();
      longint j;
      if (out_words.size() == 0) return;
      dst.phy_rx_data = out_words.pop_front();
      dst.phy_rx_err = out_flags.pop_front();
      j = out_j.pop_front();
      record.sampled[int'(j%acf_lane_line_record::RING)] = $realtime + src.clk_period / 2.0;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Transmit traffic: codewords of random length with gaps
  //--------------------------------------------------------------------
  class acf_lane_traffic;
    virtual acf_lane_if vif;
    acf_lane_rng rng;
    bit on;
    longint beats_left;
    int gap_percent;
    int word_min;
    int word_max;
    int word_length;
    int word_pos;
    bit presenting;
    longint offered;
    longint taken;

    function new(virtual acf_lane_if vif, acf_lane_rng rng);
      this.vif = vif;
      this.rng = rng;
      on = 0;
      beats_left = -1;
      gap_percent = 10;
      word_min = 1;
      word_max = 17;
      word_pos = 0;
      word_length = 1;
      presenting = 0;
      offered = 0;
      taken = 0;
    endfunction

    function void start(longint beats = -1);
      on = 1;
      beats_left = beats;
    endfunction

    function void stop();
      on = 0;
    endfunction

    function bit idle();
      return !on || beats_left == 0;
    endfunction

    // At the falling edge: the beat for the next rising edge
    function void drive();
      bit valid;
      valid = on && beats_left != 0 && !rng.chance(gap_percent) && vif.rst_n === 1'b1;
      if (!valid) begin
        vif.tx_in_valid = 0;
        vif.tx_in_soc = rng.chance(50);
        presenting = 0;
        return;
      end
      if (!presenting) begin
        if (word_pos == 0) word_length = rng.range(word_min, word_max);
        vif.tx_in_data = rng.beat();
        vif.tx_in_soc = (word_pos == 0);
        presenting = 1;
        offered++;
      end
      vif.tx_in_valid = 1;
    endfunction

    // At the rising edge
    function void sample (bit rst_n);
      if (!rst_n) begin
        word_pos   = 0;
        presenting = 0;
        return;
      end
      if (vif.tx_in_valid === 1'b1 && vif.tx_in_ready === 1'b1) begin
        taken++;
        presenting = 0;
        word_pos   = (word_pos + 1 >= word_length) ? 0 : word_pos + 1;
        if (beats_left > 0) beats_left--;
      end
    endfunction
  endclass

  //--------------------------------------------------------------------
  // APB4 master
  //--------------------------------------------------------------------
  class acf_lane_apb;
    virtual acf_lane_if vif;
    acf_lane_rng rng;
    int max_idle;
    int max_waits;
    int last_waits;
    bit busy;

    function new(virtual acf_lane_if vif, acf_lane_rng rng);
      this.vif = vif;
      this.rng = rng;
      max_idle = 2;
      max_waits = 200;
      last_waits = 0;
      busy = 0;
    endfunction

    function void release_bus();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.pprot = 0;
      vif.pstrb = 0;
    endfunction

    // One access, with idle cycles before it; idle = -1 draws them
    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit slverr, input int idle = -1);
      int waits;
      while (busy) @(negedge vif.clk);
      busy = 1;
      @(negedge vif.clk);
      repeat ((idle < 0) ? rng.range(0, max_idle) : idle) @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : rng.next();
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'(rng.range(0, 7));
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > max_waits) begin
          acf_lane_log::error($sformatf("%s: APB access to 0x%03h never completed", vif.name, addr
                              ));
          break;
        end
      end
      last_waits = waits;
      rdata = vif.prdata;
      slverr = (vif.pslverr === 1'b1);
      @(negedge vif.clk);
      release_bus();
      busy = 0;
    endtask
  endclass

  //--------------------------------------------------------------------
  // Register values of one end as written over APB
  //--------------------------------------------------------------------
  class acf_lane_regs_shadow;
    bit tx_active;
    bit [31:0] repair;
    bit [31:0] thresh;
    bit [31:0] erase;
    bit [31:0] erase_before;
    longint erase_written;
    bit [31:0] irq_en;
    bit [5:0] lane_sel;
    bit config_error;
    longint writes;

    function new();
      reset();
    endfunction

    function void reset();
      tx_active = 0;
      repair = '0;
      thresh = {21'd0, 3'(LOSS_MARKERS_RESET), 5'd0, 3'(SYNC_TOLERANCE_RESET)};
      erase = '0;
      erase_before = '0;
      erase_written = -1000;
      irq_en = '0;
      lane_sel = '0;
      config_error = 0;
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] value;
      value = old;
      for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = wdata[8*i+:8];
      return value;
    endfunction

    // ERASE bits a beat leaving rx_out in cycle c must and may carry
    function void erase_at(longint c, output mask_t must, output mask_t may);
      if (c - erase_written >= ERASE_SETTLE) begin
        must = erase;
        may  = '0;
      end else begin
        must = erase & erase_before;
        may  = erase ^ erase_before;
      end
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Environment: two ends back to back
  //
  // Public tasks and functions (e is END_A or END_B; d is a direction,
  // named by the end that transmits):
  //   wait_cycles(e, n)                 n rising edges of end e's clk
  //   reset_block(e, cycles)            rst_n of end e low for cycles of its clk
  //   reset_phy_rx(e, cycles)           phy_rx_rst_n of end e low for cycles of
  //                                     its phy_rx_clk
  //   reset_phy_rx_by_clk(e, cycles)    the same for cycles of its clk
  //   reset_both(cycles)                rst_n of both ends together
  //   apb_access(e, write, addr, wdata, strb, rdata, slverr, idle)
  //                                     one access, nothing checked
  //   apb_write(e, addr, data, strb)    write, pslverr checked low
  //   apb_read(e, addr, data)           read, pslverr checked low
  //   read_lane(e, lane, addr, value)   LANE_SEL, then one LANE register
  //   read_counter(e, addr, value)      48-bit receive counter, low then high
  //   set_tx_mode(e, active)            CTRL.TX_ACTIVE, waits until in force
  //   set_repair(e, value)              REPAIR (write while in TRAIN)
  //   restart_rx(e)                     CTRL.RX_RESTART
  //   start_traffic(e, beats) / stop_traffic(e) / traffic_idle(e)
  //   wait_aligned(e, budget)           end e's receiver aligned on every lane
  //                                     the model knows to be working
  //   wait_delivered(budget)            every expected beat delivered
  //   tolerate_losses(d, on)            beats of direction d may be missing from
  //                                     now until called with on = 0; delivery
  //                                     then resumes at a codeword start
  //   bring_up(active)                  reset both, wait aligned, then ACTIVE
  //   finish()                          stop traffic, drain, final checks
  //   check(condition, message)        one counted check
  //   set_clock(e, period_ns, start)    clk period of end e and its first edge
  //   set_rx_phase(e, ns)               phy_rx_clk of end e behind the far clk
  //   stop_clock(e, ns)                 clk of end e held high for about ns
  //   channel[d]                        settings of direction d, see
  //                                     acf_lane_channel (skew, wiring, modes,
  //                                     errors, flags, slips, forced words)
  //   model[d], scoreboard[d], tx[d]    reference model of direction d
  // Resets go through these tasks, so that the model sees them.
  //--------------------------------------------------------------------
  class acf_lane_env;
    virtual acf_lane_if vif[2];
    acf_lane_rng rng;
    acf_lane_channel channel[2];
    acf_lane_traffic traffic[2];
    acf_lane_apb apb[2];
    acf_lane_regs_shadow regs[2];
    acf_lane_tx_model tx[2];
    acf_lane_line_decoder decoder[2];
    acf_lane_rx_model model[2];
    acf_lane_scoreboard scoreboard[2];
    int unsigned seed;
    bit running;
    bit check_line;

    longint cycle[2];
    bit rst_seen[2];
    int phy_low_edges[2];
    int phy_high_edges[2];
    longint accepted_total[2];
    tx_beat_t accepted[2][$];
    longint tx_latency_min[2];
    longint tx_latency_max[2];
    longint tx_latency_count[2];
    longint tx_marker_seen[2];
    longint period_beats[2];
    longint period_last[2];
    longint period_min[2];
    longint period_max[2];
    longint periods[2];
    longint rx_beats[2];
    tx_cycle_t last_rec[2];

    function new(virtual acf_lane_if vif_a, virtual acf_lane_if vif_b, int unsigned seed);
      vif[END_A] = vif_a;
      vif[END_B] = vif_b;
      this.seed = seed;
      rng = new(seed);
      channel[END_A] = new("A to B", vif_a, vif_b, rng);
      channel[END_B] = new("B to A", vif_b, vif_a, rng);
      for (int e = 0; e < 2; e++) begin
        traffic[e] = new(vif[e], rng);
        apb[e] = new(vif[e], rng);
        regs[e] = new();
        tx[e] = new({end_name(e), " transmit"});
        decoder[e] = new(end_name(e));
        model[e] = new({end_name(e), " to ", end_name(1 - e)}, channel[e].record);
        scoreboard[e] = new({end_name(e), " to ", end_name(1 - e)}, model[e]);
        vif[e].name = (e == END_A) ? "A" : "B";
        cycle[e] = -1;
        rst_seen[e] = 0;
        phy_low_edges[e] = 0;
        phy_high_edges[e] = 0;
        accepted_total[e] = 0;
        tx_latency_min[e] = 1000;
        tx_latency_max[e] = -1;
        tx_latency_count[e] = 0;
        tx_marker_seen[e] = 0;
        period_beats[e] = 0;
        period_last[e] = -1;
        period_min[e] = 1 << 30;
        period_max[e] = -1;
        periods[e] = 0;
        rx_beats[e] = 0;
      end
      running = 0;
      check_line = 1;
    endfunction

    //------------------------------------------------------------------
    // Clocked work, called by the top
    //------------------------------------------------------------------
    function void drive_end(int e);
      traffic[e].drive();
    endfunction

    function void drive_rx(int e);
      channel[1-e].drive();
    endfunction

    // Rising edge of end e's clk
    function void sample_end(int e);
      virtual acf_lane_if v;
      tx_cycle_t rec;
      bit rst, take;
      v = vif[e];
      cycle[e]++;
      if (!running) return;
      rst  = (v.rst_n === 1'b1);
      take = rst && v.tx_in_valid === 1'b1 && v.tx_in_ready === 1'b1;

      // Transmit line against the model
      tx[e].step(cycle[e], rst, take, v.tx_in_soc === 1'b1, v.tx_in_data, rec);
      if (check_line && rec.kind != LINE_START) begin
        acf_lane_log::check(v.phy_tx_data === rec.line, $sformatf(
                            "%s: phy_tx_data differs from the line format in cycle %0d (%s)",
                            end_name(
                                e
                            ),
                            cycle[e],
                            line_text(
                                v.phy_tx_data, rec
                            )
                            ));
        acf_lane_log::check(v.tx_in_ready === rec.ready, $sformatf(
                            "%s: tx_in_ready %b, expected %b in cycle %0d",
                            end_name(
                                e
                            ),
                            v.tx_in_ready,
                            rec.ready,
                            cycle[e]
                            ));
      end
      last_rec[e] = rec;
      traffic[e].sample(rst);
      throughput(e, rec, take);

      // Independent decode of the line, and transmit latency
      decoder[e].step(cycle[e], rst, v.phy_tx_data);
      if (take) begin
        tx_beat_t b;
        b.cycle = cycle[e];
        b.soc = v.tx_in_soc;
        b.data = v.tx_in_data;
        b.id = accepted_total[e]++;
        accepted[e].push_back(b);
      end
      if (!rst) accepted[e].delete();
      while (decoder[e].beats.size() > 0) tx_decoded(e, decoder[e].beats.pop_front());

      // Channel, then the model of this direction
      channel[e].sample(cycle[e], v.phy_tx_data);
      model[e].push_tx(rec);
      model[e].advance();
      scoreboard[e].process();

      // Receive output of this end, from the other direction
      if (v.rx_out_valid === 1'b1) receive(e);
      port_checks(e, rst);
      apb_monitor(e);
    endfunction

    function string line_text(line_t seen, tx_cycle_t rec);
      for (int p = 0; p < PHYS_LANES; p++)
      if (lane_word(seen, p) !== lane_word(rec.line, p))
        return $sformatf(
            "lane %0d 0x%03h, expected 0x%03h, beat %0d of the period",
            p,
            lane_word(
                seen, p
            ),
            lane_word(
                rec.line, p
            ),
            rec.pos
        );
      return "unknown bits";
    endfunction

    function void throughput(int e, tx_cycle_t rec, bit take);
      if (rec.kind == LINE_MARKER && rec.pos == 0) begin
        if (period_last[e] >= 0 && rec.active && period_last[e] == cycle[e] - AM_PERIOD) begin
          periods[e]++;
          if (period_beats[e] < period_min[e]) period_min[e] = period_beats[e];
          if (period_beats[e] > period_max[e]) period_max[e] = period_beats[e];
        end
        period_last[e]  = rec.active ? cycle[e] : -1;
        period_beats[e] = 0;
      end
      if (rec.kind == LINE_DATA) period_beats[e]++;
    endfunction

    function void clear_throughput(int e);
      period_last[e] = -1;
      period_min[e] = 1 << 30;
      period_max[e] = -1;
      periods[e] = 0;
    endfunction

    function void tx_decoded(int e, line_beat_t b);
      tx_beat_t a;
      longint   latency;
      if (accepted[e].size() == 0) begin
        acf_lane_log::error($sformatf(
                            "%s: the line carries a beat that was never accepted", end_name(e)));
        return;
      end
      a = accepted[e].pop_front();
      latency = b.cycle - a.cycle;
      acf_lane_log::check(a.data == b.data && a.soc == b.soc, $sformatf(
                          "%s: beat %0d accepted in cycle %0d is not the beat on the line in cycle %0d",
                          end_name(
                              e
                          ),
                          a.id,
                          a.cycle,
                          b.cycle
                          ));
      if (latency < tx_latency_min[e]) tx_latency_min[e] = latency;
      if (latency > tx_latency_max[e]) tx_latency_max[e] = latency;
      tx_latency_count[e]++;
    endfunction

    function void receive(int e);
      rx_seen_t s;
      int d;
      d = 1 - e;
      s.at = $realtime;
      s.horizon = cycle[d];
      s.soc = (vif[e].rx_out_soc === 1'b1);
      s.data = vif[e].rx_out_data;
      s.erase = vif[e].rx_out_erase;
      regs[e].erase_at(cycle[e], s.erase_must, s.erase_may);
      rx_beats[e]++;
      scoreboard[d].add(s);
    endfunction

    function void port_checks(int e, bit rst);
      virtual acf_lane_if v;
      v = vif[e];
      if (!rst) begin
        acf_lane_log::check(v.tx_in_ready !== 1'b1 && v.rx_out_valid !== 1'b1 && v.pready !== 1'b1,
                            $sformatf("%s: a port takes transfers while rst_n is low", end_name(e)
                            ));
      end

      // Receive reset alone. Beats written before it may leave up to the
      // fourth edge after phy_rx_rst_n falls. From then to the third edge
      // after it rises the clk side is surely in reset, so nothing leaves.
      if (!rst || !rst_seen[e]) begin
        phy_low_edges[e]  = 0;
        phy_high_edges[e] = 0;
      end else if (v.phy_rx_rst_n === 1'b0) begin
        if (phy_high_edges[e] > 0) phy_low_edges[e] = 0;
        phy_low_edges[e]++;
        phy_high_edges[e] = 0;
      end else if (phy_low_edges[e] > 0) phy_high_edges[e]++;
      if (phy_low_edges[e] >= RX_RESET_SEEN && phy_high_edges[e] <= RX_RESET_EXIT &&
          phy_low_edges[e] + phy_high_edges[e] > RX_RESET_ENTRY)
        acf_lane_log::check(v.rx_out_valid !== 1'b1, $sformatf(
                            "%s: rx_out_valid high %0d edges after phy_rx_rst_n fell, %0d after it rose",
                            end_name(
                                e
                            ),
                            phy_low_edges[e] + phy_high_edges[e],
                            phy_high_edges[e]
                            ));
      rst_seen[e] = rst;
    endfunction

    // Register writes as the block takes them
    function void apb_monitor(int e);
      virtual acf_lane_if v;
      acf_lane_regs_shadow s;
      bit [31:0] value;
      v = vif[e];
      s = regs[e];
      if (v.rst_n !== 1'b1) begin
        s.reset();
        return;
      end
      if (!(v.psel === 1'b1 && v.penable === 1'b1 && v.pready === 1'b1 && v.pwrite === 1'b1))
        return;
      if (v.pslverr === 1'b1) return;
      s.writes++;
      case ({
        v.paddr[11:2], 2'b00
      })
        REG_CTRL: begin
          value = s.merge({31'd0, s.tx_active}, v.pwdata, v.pstrb);
          if (v.pstrb[0]) begin
            s.tx_active = value[0];
            tx[e].request(cycle[e], s.tx_active, s.repair);
            if (value[1]) model[1-e].add_event(cycle[1-e], EV_RESTART);
            if (value[2]) model[1-e].add_event(cycle[1-e] + 20, EV_CLEAR);
          end
        end
        REG_REPAIR: begin
          value = s.merge(s.repair, v.pwdata, v.pstrb);
          // Taken only while TRAIN is requested and in force
          if (!s.tx_active && !tx[e].active && repair_legal(value)) begin
            s.repair = value & repair_mask();
            tx[e].request(cycle[e], s.tx_active, s.repair);
          end else begin
            s.config_error = 1;
          end
        end
        REG_THRESH: begin
          s.thresh = s.merge(s.thresh, v.pwdata, v.pstrb) & 32'h0000_0707;
          model[1-e].add_event(cycle[1-e] + 20, EV_THRESH, int'(s.thresh));
        end
        REG_ERASE: begin
          s.erase_before = s.erase;
          s.erase = s.merge(s.erase, v.pwdata, v.pstrb);
          s.erase_written = cycle[e];
        end
        REG_IRQ_EN: s.irq_en = s.merge(s.irq_en, v.pwdata, v.pstrb) & 32'h3F;
        REG_LANE_SEL: s.lane_sel = s.merge({26'd0, s.lane_sel}, v.pwdata, v.pstrb) & 32'h3F;
        default: ;
      endcase
    endfunction

    function bit [31:0] repair_mask();
      bit [31:0] mask;
      mask = '0;
      for (int j = 0; j < SPARE_LANES; j++) mask[8*j+:8] = 8'hBF;
      return mask;
    endfunction

    //------------------------------------------------------------------
    // Public tasks
    //------------------------------------------------------------------
    function void check(bit condition, string message);
      acf_lane_log::check(condition, message);
    endfunction

    task wait_cycles(int e, longint n);
      repeat (n) @(posedge vif[e].clk);
    endtask

    function void set_clock(int e, real period_ns);
      vif[e].clk_period = period_ns;
    endfunction

    function void set_rx_phase(int e, real ns);
      vif[e].rx_clk_delay = ns;
    endfunction

    task reset_block(int e, int cycles = 8);
      @(negedge vif[e].clk);
      vif[e].rst_n = 0;
      apb[e].release_bus();
      apb[e].busy = 0;
      model[1-e].add_event(cycle[1-e], EV_RESET_BEGIN, 1);
      repeat (cycles) @(negedge vif[e].clk);
      vif[e].rst_n = 1;
      model[1-e].add_event(cycle[1-e], EV_RESET_END);
    endtask

    task reset_both(int cycles = 8);
      fork
        reset_block(END_A, cycles);
        reset_block(END_B, cycles);
      join
    endtask

    task reset_phy_rx(int e, int cycles = 8);
      @(negedge vif[e].phy_rx_clk);
      vif[e].phy_rx_rst_n = 0;
      model[1-e].add_event(cycle[1-e], EV_RESET_BEGIN, 0);
      repeat (cycles) @(negedge vif[e].phy_rx_clk);
      @(posedge vif[e].phy_rx_clk);
      #(vif[e].clk_period / 100.0);
      vif[e].phy_rx_rst_n = 1;
      model[1-e].add_event(cycle[1-e], EV_RESET_END);
    endtask

    // The same, timed by end e's own clk, for a phy_rx_clk that is stopped
    task reset_phy_rx_by_clk(int e, int cycles = 8);
      @(negedge vif[e].clk);
      #(vif[e].clk_period / 4.0);
      vif[e].phy_rx_rst_n = 0;
      model[1-e].add_event(cycle[1-e], EV_RESET_BEGIN, 0);
      repeat (cycles) @(negedge vif[e].clk);
      #(vif[e].clk_period / 4.0);
      vif[e].phy_rx_rst_n = 1;
      model[1-e].add_event(cycle[1-e], EV_RESET_END);
    endtask

    task apb_access(int e, bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                    output bit [31:0] rdata, output bit slverr, input int idle = -1);
      apb[e].access(write, addr, wdata, strb, rdata, slverr, idle);
    endtask

    task apb_write(int e, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit slverr;
      apb[e].access(1, addr, data, strb, rdata, slverr);
      check(!slverr, $sformatf("%s: write of 0x%03h ended with pslverr", end_name(e), addr));
    endtask

    task apb_read(int e, bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      apb[e].access(0, addr, '0, 4'h0, data, slverr);
      check(!slverr, $sformatf("%s: read of 0x%03h ended with pslverr", end_name(e), addr));
    endtask

    task read_lane(int e, int lane, bit [11:0] addr, output bit [31:0] value);
      apb_write(e, REG_LANE_SEL, lane);
      apb_read(e, addr, value);
    endtask

    task read_counter(int e, bit [11:0] addr, output longint value);
      bit [31:0] low, high;
      apb_read(e, addr, low);
      apb_read(e, addr + 12'h4, high);
      value = {high[15:0], low};
    endtask

    // A mode change is in force at the first marker 4 cycles after the write
    task set_tx_mode(int e, bit active);
      bit [31:0] value;
      value = regs[e].tx_active ? CTRL_TX_ACTIVE : '0;
      value[0] = active;
      apb_write(e, REG_CTRL, value);
      wait_tx_settled(e);
    endtask

    task wait_tx_settled(int e);
      longint budget;
      budget = 2 * AM_PERIOD + 16;
      while (tx[e].pending() && budget > 0) begin
        @(posedge vif[e].clk);
        budget--;
      end
      check(!tx[e].pending(), $sformatf("%s: transmit change never took effect", end_name(e)));
    endtask

    task set_repair(int e, bit [31:0] value);
      apb_write(e, REG_REPAIR, value);
      wait_tx_settled(e);
    endtask

    task restart_rx(int e);
      bit [31:0] value;
      value = regs[e].tx_active ? CTRL_TX_ACTIVE : '0;
      apb_write(e, REG_CTRL, value | CTRL_RX_RESTART);
    endtask

    function void start_traffic(int e, longint beats = -1);
      traffic[e].start(beats);
    endfunction

    function void stop_traffic(int e);
      traffic[e].stop();
    endfunction

    function void tolerate_losses(int d, bit on);
      if (on) model[d].tolerate(cycle[d] - acf_lane_rx_model::PIPE_SLACK, NEVER - 1);
      else model[d].tolerate(model[d].optional_from, cycle[d]);
    endfunction

    function bit traffic_idle(int e);
      return traffic[e].idle();
    endfunction

    // Receiver of end e: rx_aligned high, and in the model the framing lane
    // has its source and no lane is between fault and lock
    task wait_aligned(int e, longint budget = 8 * AM_PERIOD + 1000);
      while (budget > 0 && !(vif[e].rx_aligned === 1'b1 && model_aligned(
          1 - e
      ))) begin
        @(posedge vif[e].clk);
        budget--;
      end
      check(budget > 0, $sformatf("%s: receiver not aligned in time", end_name(e)));
    endtask

    function bit model_aligned(int d);
      acf_lane_rx_model m;
      m = model[d];
      if (m.in_reset || m.framing_source() < 0) return 0;
      for (int r = 0; r < PHYS_LANES; r++) if (m.state[r] == LANE_MAYBE) return 0;
      return 1;
    endfunction

    // Every beat the model expects is delivered, and the model has passed
    // every beat seen
    task wait_delivered(longint budget = 4 * AM_PERIOD + 2000);
      while (budget > 0 && (scoreboard[END_A].pending() > 0 || scoreboard[END_B].pending() > 0 ||
                            scoreboard[END_A].seen.size() > 0 ||
                            scoreboard[END_B].seen.size() > 0)) begin
        @(posedge vif[END_A].clk);
        budget--;
      end
      check(budget > 0, $sformatf(
            "beats still due: %0d A to B, %0d B to A",
            scoreboard[END_A].pending(),
            scoreboard[END_B].pending()
            ));
    endtask

    task bring_up(bit active = 1);
      reset_both();
      fork
        wait_aligned(END_A);
        wait_aligned(END_B);
      join
      if (active)
        fork
          set_tx_mode(END_A, 1);
          set_tx_mode(END_B, 1);
        join
    endtask

    //------------------------------------------------------------------
    // Clock gating
    //------------------------------------------------------------------
    // End e's clk, and with it the far end's phy_rx_clk, held high for
    // about ns. The far end's phy_rx_clk must follow with a delay below
    // half a period (set_rx_phase), because the top picks its edge from
    // the period in force at the stopping edge.
    bit clock_stopped[2];

    task stop_clock(int e, real ns);
      real nominal;
      nominal = vif[e].clk_period;
      @(negedge vif[e].clk);
      clock_stopped[e]  = 1;
      vif[e].clk_period = 2.0 * ns;
      @(posedge vif[e].clk);
      vif[e].clk_period = nominal;
      #(ns);
      clock_stopped[e] = 0;
    endtask

    task finish();
      stop_traffic(END_A);
      stop_traffic(END_B);
      wait_cycles(END_A, 64);
      wait_delivered();
      wait_cycles(END_A, acf_lane_rx_model::LAG + 64);
      for (int d = 0; d < 2; d++) scoreboard[d].finish();
    endtask

    function void print();
      for (int d = 0; d < 2; d++) begin
        scoreboard[d].print();
        $display(
            "%s: model made %0d beats, %0d restarts, %0d undecodable, %0d stops, %0d beats lost to framing",
            model[d].name, model[d].items_made, model[d].restarts, model[d].undecodable,
            model[d].stops, model[d].beats_lost_to_framing);
        $display("%s: channel flipped %0d random and %0d chosen bits, flagged %0d words",
                 channel[d].name, channel[d].random_flips, channel[d].chosen_flips,
                 channel[d].flags_set);
      end
    endfunction
  endclass

endpackage
