// Lane receive resets at random points of the block clock period

package acf_lane_tests_reset_pkg;

  timeunit 1ns; timeprecision 1fs;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;
  import acf_lane_tests_pkg::*;

  //--------------------------------------------------------------------
  // lane_reset_phase: phy_rx_rst_n of one end at a time, alternating,
  // in traffic, each edge at a random fs offset from a clk edge
  //--------------------------------------------------------------------
  class test_reset_phase extends acf_lane_test;
    // LOSS_MARKERS 1, so that one spoiled marker raises LANE_LOST
    localparam bit [31:0] THRESH_VALUE = 32'h0000_0103;
    localparam bit [31:0] LANE_STATE_MASK = 32'h0000_3F03;
    localparam int KIND_PLAIN = 0;
    localparam int KIND_READ = 1;
    localparam int KIND_CAUSE = 2;
    localparam int KIND_OVERLAP = 3;
    localparam int KINDS = 4;
    // The clk side enters reset at the third or fourth edge after the
    // fall, so the values sampled at the fifth are those of reset
    localparam int ENTRY_EDGES = 5;

    int rounds;

    // Round state shared with the watcher
    bit driving;
    bit fell;
    int edges;
    longint after_rise;
    longint aligned_cycles;
    longint first_cycles;

    // Counts
    int pulses[2];
    int overlaps;
    int reads_in_flight;
    int reads_cut;
    int reads_answered;
    int causes_in_flight;
    int causes_seen;
    int causes_kept;
    longint aligned_min;
    longint aligned_max;
    longint first_min;
    longint first_max;

    function new(acf_lane_env env);
      super.new(env, "lane_reset_phase");
      if (!$value$plusargs("RESETS=%d", rounds)) rounds = 32;
      pulses = '{0, 0};
      overlaps = 0;
      reads_in_flight = 0;
      reads_cut = 0;
      reads_answered = 0;
      causes_in_flight = 0;
      causes_seen = 0;
      causes_kept = 0;
      aligned_min = 1 << 30;
      aligned_max = -1;
      first_min = 1 << 30;
      first_max = -1;
    endfunction

    // A point of end e's clk period, in ns with fs steps, never on an edge
    function real phase(int e);
      int period_fs;
      period_fs = int'(env.vif[e].clk_period * 1.0e6);
      return real'(env.rng.range(1, period_fs - 1)) * 1.0e-6;
    endfunction

    // phy_rx_rst_n of end e low for at least `cycles` clk periods. Both
    // edges fall at random points of the period; the model hears of them
    // as reset_phy_rx tells it.
    task pulse(int e, int cycles);
      virtual acf_lane_if v;
      v = env.vif[e];
      @(posedge v.clk);
      #(phase(e));
      v.phy_rx_rst_n = 0;
      env.model[1-e].add_event(env.cycle[1-e], EV_RESET_BEGIN, 0);
      pulses[e]++;
      #(real'(cycles) * v.clk_period + phase(e));
      v.phy_rx_rst_n = 1;
      env.model[1-e].add_event(env.cycle[1-e], EV_RESET_END);
    endtask

    // Next far cycle of direction d, at least lead cycles ahead, that
    // holds marker beat 0
    function longint next_marker(int d, int lead);
      longint t;
      t = env.cycle[d] + lead;
      for (int i = 0; i < 2 * AM_PERIOD; i++) begin
        if (env.tx[d].position_at(t) == 0) return t;
        t++;
      end
      check(0, $sformatf("%s transmits no marker", end_name(d)));
      return t;
    endfunction

    function string kind_name(int kind);
      case (kind)
        KIND_READ: return "read in flight";
        KIND_CAUSE: return "cause raised";
        KIND_OVERLAP: return "two pulses";
        default: return "plain";
      endcase
    endfunction

    function bit [31:0] lane_state_expected(int e, int r);
      return LANE_STATE_LOCKED | LANE_STATE_ALIGNED | (32'(env.model[1-e].label[r]) << 8);
    endfunction

    // From the round's first fall: quiet outputs from the entry edge on,
    // the first beat after it at a codeword start, then realignment and
    // the first beat counted in clk edges after the last rise
    task watch(int e);
      virtual acf_lane_if v;
      bit first_done, aligned_done;
      v = env.vif[e];
      wait (v.phy_rx_rst_n === 1'b0);
      fell = 1;
      edges = 0;
      after_rise = 0;
      first_done = 0;
      aligned_done = 0;
      aligned_cycles = -1;
      first_cycles = -1;
      while (!(first_done && aligned_done) && after_rise <= 8 * AM_PERIOD) begin
        @(posedge v.clk);
        edges++;
        if (!driving) after_rise++;
        if (edges == ENTRY_EDGES)
          check(v.rx_out_valid === 1'b0 && v.rx_aligned === 1'b0, $sformatf(
                "%s: rx_out_valid %b, rx_aligned %b at the fifth clk edge of a receive reset",
                end_name(
                    e
                ),
                v.rx_out_valid,
                v.rx_aligned
                ));
        if (!first_done && edges >= ENTRY_EDGES && v.rx_out_valid === 1'b1) begin
          first_done   = 1;
          first_cycles = driving ? 0 : after_rise;
          check(v.rx_out_soc === 1'b1, $sformatf(
                "%s: delivery after a receive reset resumed without a codeword start", end_name(e)
                ));
        end
        if (!aligned_done && !driving && after_rise >= 16 && v.rx_aligned === 1'b1) begin
          aligned_done   = 1;
          aligned_cycles = after_rise;
        end
      end
    endtask

    // A read of LANE_STATE on end e, with the reset falling `delay` clk
    // edges after its first access cycle
    task read_round(int e, int length);
      virtual acf_lane_if v;
      bit [31:0] value, expected;
      bit slverr, in_flight;
      int r, delay, end_edge;
      v = env.vif[e];
      r = env.rng.range(0, PHYS_LANES - 1);
      env.apb_write(e, REG_LANE_SEL, r);
      expected = lane_state_expected(e, r);
      delay = env.rng.range(0, 6);
      in_flight = 0;
      end_edge = -1;
      fork
        begin
          env.apb_access(e, 0, REG_LANE_STATE, '0, '0, value, slverr, 0);
          if (fell) end_edge = edges;
        end
        begin
          do @(posedge v.clk); while (!(v.psel === 1'b1 && v.penable === 1'b1));
          repeat (delay) @(posedge v.clk);
          fork
            pulse(e, length);
            begin
              wait (v.phy_rx_rst_n === 1'b0);
              in_flight = env.apb[e].busy && v.psel === 1'b1 && v.pready !== 1'b1;
            end
          join
        end
      join

      // A read cut by the reset ends with pslverr and zero; one answered
      // before the clk side entered reset carries its value
      if (slverr)
        check(value == 0, $sformatf(
              "%s: read of lane %0d ended with pslverr and data 0x%08h", end_name(e), r, value));
      else
        check((value & LANE_STATE_MASK) == expected, $sformatf(
              "%s: lane %0d LANE_STATE 0x%08h at a receive reset, expected 0x%08h",
              end_name(
                  e
              ),
              r,
              value,
              expected
              ));
      if (!in_flight) return;
      reads_in_flight++;
      if (slverr) reads_cut++;
      else reads_answered++;
      check(end_edge >= 0 && end_edge <= ENTRY_EDGES, $sformatf(
            "%s: read waiting at a receive reset ended at clk edge %0d after the fall",
            end_name(
                e
            ),
            end_edge
            ));
    endtask

    // A spare lane's marker spoiled so that end e raises LANE_LOST, and
    // the reset either while the event crosses or once CAUSE holds it
    task cause_round(int e, int length, output bit must_keep);
      int d, r, waited;
      longint t, k;
      bit [31:0] cause;
      d = 1 - e;
      r = rx_lane_of(d, FIRST_SPARE + env.rng.range(0, SPARE_LANES - 1));
      t = next_marker(d, 16);
      env.channel[d].flip_tx(r, t + 2, env.rng.range(0, LANE_W - 1));
      must_keep = env.rng.chance(50);
      if (must_keep) begin
        waited = 0;
        do begin
          env.apb_read(e, REG_CAUSE, cause);
          waited++;
        end while ((cause & CAUSE_LANE_LOST) == 0 && waited < 200);
        check((cause & CAUSE_LANE_LOST) != 0, $sformatf(
              "%s: no LANE_LOST after a spoiled marker on lane %0d", end_name(e), r));
        env.wait_cycles(e, env.rng.range(0, 8));
      end else begin
        causes_in_flight++;
        k = env.rng.range(0, 40);
        while (env.cycle[d] < t + k) env.wait_cycles(e, 1);
      end
      pulse(e, length);
    endtask

    // CAUSE of each end holds no bit but the allowed ones, then is cleared
    task check_causes(int reset_end, bit [31:0] allowed, bit must_keep);
      bit [31:0] cause;
      for (int e = 0; e < 2; e++) begin
        bit [31:0] own;
        own = (e == reset_end) ? allowed : '0;
        env.apb_read(e, REG_CAUSE, cause);
        check((cause & ~own) == 0, $sformatf(
              "%s: CAUSE 0x%02h after a receive reset of %s, allowed 0x%02h",
              end_name(
                  e
              ),
              cause,
              end_name(
                  reset_end
              ),
              own
              ));
        if (e == reset_end && (own & CAUSE_LANE_LOST) != 0) begin
          if ((cause & CAUSE_LANE_LOST) != 0) begin
            if (must_keep) causes_kept++;
            else causes_seen++;
          end
          if (must_keep)
            check((cause & CAUSE_LANE_LOST) != 0, $sformatf(
                  "%s: LANE_LOST set before the receive reset was lost", end_name(e)));
        end
        if (cause != 0) begin
          env.apb_write(e, REG_CAUSE, cause);
          env.wait_cycles(e, 2);
        end
        check(env.vif[e].irq === 1'b0, $sformatf("%s: irq high with CAUSE cleared", end_name(e)));
      end
    endtask

    task round(int index);
      int e, kind, length;
      bit must_keep;
      bit [31:0] allowed, status, value;
      e = index % 2;
      kind = (index / 2) % KINDS;
      length = env.rng.range(2, 60);
      allowed = '0;
      must_keep = 0;
      $display("%s: round %0d, %s, %s, %0d cycles", name, index, end_name(e), kind_name(kind),
               length);
      driving = 1;
      fell = 0;
      fork
        watch(e);
        begin
          case (kind)
            KIND_READ: read_round(e, length);
            KIND_CAUSE: begin
              cause_round(e, length, must_keep);
              allowed = CAUSE_LANE_LOST;
            end
            KIND_OVERLAP: begin
              // The second pulse falls while the receive half still leaves
              // the first
              pulse(e, length);
              env.wait_cycles(e, env.rng.range(0, 5));
              pulse(e, env.rng.range(2, 60));
              overlaps++;
            end
            default:   pulse(e, length);
          endcase
          driving = 0;
        end
      join

      check(aligned_cycles >= 0 && first_cycles >= 0, $sformatf(
            "%s: %s after a receive reset",
            end_name(
                e
            ),
            aligned_cycles < 0 ? "no realignment" : "no beat delivered"
            ));
      if (aligned_cycles >= 0) begin
        if (aligned_cycles < aligned_min) aligned_min = aligned_cycles;
        if (aligned_cycles > aligned_max) aligned_max = aligned_cycles;
      end
      if (first_cycles >= 0) begin
        if (first_cycles < first_min) first_min = first_cycles;
        if (first_cycles > first_max) first_max = first_cycles;
      end

      // Registers and a fresh read after it
      env.wait_aligned(e);
      env.apb_read(e, REG_STATUS, status);
      check(
          (status & (STATUS_RX_RESET | STATUS_READ_BLOCKED)) == 0 && (status & STATUS_ALIGNED) != 0,
          $sformatf("%s: STATUS 0x%02h after a receive reset", end_name(e), status));
      if (kind == KIND_READ) begin
        int r;
        r = env.rng.range(0, PHYS_LANES - 1);
        env.read_lane(e, r, REG_LANE_STATE, value);
        check((value & LANE_STATE_MASK) == lane_state_expected(e, r), $sformatf(
              "%s: lane %0d LANE_STATE 0x%08h after a cut read, expected 0x%08h",
              end_name(
                  e
              ),
              r,
              value,
              lane_state_expected(
                  e, r
              )
              ));
      end
      check_causes(e, allowed, must_keep);
      env.wait_cycles(e, env.rng.range(0, AM_PERIOD));
    endtask

    virtual task run();
      acf_lane_scoreboard s;
      random_skew(END_A, 0, 39);
      random_skew(END_B, 0, 39);
      env.channel[END_A].shuffle();
      bring_up_train();
      go_active();
      for (int e = 0; e < 2; e++) begin
        env.apb_write(e, REG_THRESH, THRESH_VALUE);
        env.apb_write(e, REG_IRQ_EN, 32'h3F);
        env.traffic[e].gap_percent = 10;
        env.traffic[e].word_max = 17;
        env.start_traffic(e);
      end
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      for (int i = 0; i < rounds; i++) round(i);
      env.wait_cycles(END_A, 2 * AM_PERIOD);
      env.finish();

      measure({name, " realigned, worst"}, aligned_max, 4 * AM_PERIOD, 0, "cycles");
      measure({name, " first beat, worst"}, first_max, 4 * AM_PERIOD, 0, "cycles");
      $display("%s: %0d pulses on A, %0d on B, %0d falling while the last one left", name,
               pulses[END_A], pulses[END_B], overlaps);
      $display("%s: %0d reads in flight at the fall, %0d cut, %0d answered", name, reads_in_flight,
               reads_cut, reads_answered);
      $display("%s: LANE_LOST kept %0d times, seen after %0d of %0d resets with it in flight",
               name, causes_kept, causes_seen, causes_in_flight);
      $display("%s: realigned after %0d to %0d cycles, first beat after %0d to %0d", name,
               aligned_min, aligned_max, first_min, first_max);
      check(pulses[END_A] + pulses[END_B] >= rounds, "fewer pulses than rounds");
      check(rounds < 2 * KINDS || reads_cut > 0, "no read was cut by a receive reset");
      for (int d = 0; d < 2; d++) begin
        s = env.scoreboard[d];
        check(s.lost == 0 && s.unexpected == 0 && s.fake_beats == 0 && s.changed_symbols == 0,
              $sformatf(
              "%s: %0d lost, %0d unexpected, %0d made-up beats, %0d changed symbols",
              s.name,
              s.lost,
              s.unexpected,
              s.fake_beats,
              s.changed_symbols
              ));
        check(s.matched_beats > 0, $sformatf("%s: no beat delivered", s.name));
        $display("%s: %0d beats of %0d sent delivered, %0d passed over, %0d resumes", s.name,
                 s.matched_beats, env.tx[d].beats_sent, s.skipped, s.resumes);
      end
    endtask
  endclass

  task automatic run_reset_test(input string name, input acf_lane_env env, output bit known);
    test_reset_phase reset_phase;
    known = (name == "lane_reset_phase");
    if (!known) return;
    reset_phase = new(env);
    reset_phase.run();
  endtask

endpackage
