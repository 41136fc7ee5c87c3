// Unit testbench of the lane deskew, driven by a model of the aligned lanes
module tb_lane_deskew;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
`ifdef TB_DEFAULT_PERIOD
  localparam integer AM_PERIOD = 2048;
`else
  localparam integer AM_PERIOD = 64;
`endif
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  localparam int P = AM_PERIOD;
  localparam int S = SKEW_WORDS;
  localparam int PL = PHYS_LANES;
  localparam int LAG = ALN_MARK_LAG;
  localparam int FL = FRAMING_LABEL;
  localparam int WAIT = FRAMING_WAIT_PERIODS * AM_PERIOD;
  localparam int DELAY_MASK = (1 << DELAY_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PL-1:0] aln_locked;
  logic [PL*LABEL_W-1:0] aln_label;
  logic [PL-1:0] aln_marker;
  logic rxs_restart;
  logic rxs_cfg_valid;
  logic dsk_restart;
  logic [PL*DELAY_W-1:0] dsk_delay;
  logic [PL-1:0] dsk_aligned;
  logic [PL-1:0] dsk_out_of_range;
  logic dsk_t_valid;
  logic dsk_marker_first;
  logic dsk_marker_beat;
  logic dsk_skew_error;
  logic dsk_lane_lost;

  always #5 clk = ~clk;

  acf_lane_deskew #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .aln_locked(aln_locked),
      .aln_label(aln_label),
      .aln_marker(aln_marker),
      .rxs_restart(rxs_restart),
      .rxs_cfg_valid(rxs_cfg_valid),
      .dsk_restart(dsk_restart),
      .dsk_delay(dsk_delay),
      .dsk_aligned(dsk_aligned),
      .dsk_out_of_range(dsk_out_of_range),
      .dsk_t_valid(dsk_t_valid),
      .dsk_marker_first(dsk_marker_first),
      .dsk_marker_beat(dsk_marker_beat),
      .dsk_skew_error(dsk_skew_error),
      .dsk_lane_lost(dsk_lane_lost)
  );

  // Results
  int cycle;
  int passed;
  int failed;

  task automatic check(input bit ok, input string what, input int index = -1);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("cycle %0d: %s %0d", cycle, what, index);
    end
  endtask

  // Loop bound held in a variable, so that no loop is unrolled
  int lanes = PL;

  function automatic int wrap(input int value);
    int r;
    r = value % P;
    return r < 0 ? r + P : r;
  endfunction

  // Far end and channel: lane p has its sync beat 0 in delay stage 0 at
  // far_base + lane_off[p] + n * P. A dead lane sends no marker.
  int far_base;
  int lane_label[PL];
  int lane_off  [PL];
  bit lane_dead [PL];
  int lane_extra[PL];

  function automatic bit sync_at(input int p, input int t);
    return !lane_dead[p] && wrap(t - far_base - lane_off[p]) == 0;
  endfunction

  // Lane alignment model. A lane locks at the marker of its second sighting
  // (plus lane_extra more), pulses its marker at every expected marker while
  // locked, and unlocks the cycle after its second bad marker in a row or a
  // forced loss. A restart unlocks every lane the cycle after it is seen, and
  // no lane locks while it is high.
  bit a_locked[PL];
  int a_sched[PL];
  int a_bad[PL];
  int a_search_from[PL];
  int a_sight[PL];
  int a_force_loss[PL];
  bit a_unlock_next[PL];
  int a_label[PL];
  int a_lock_count[PL];
  int a_loss_count[PL];

  bit restart_before;

  task automatic align_step(input bit restart_now);
    for (int p = 0; p < lanes; p++) begin
      aln_marker[p] = 1'b0;
      if (restart_before || a_unlock_next[p]) begin
        if (a_locked[p]) a_loss_count[p]++;
        a_locked[p] = 1'b0;
        a_sight[p] = 0;
        a_unlock_next[p] = 1'b0;
        a_search_from[p] = cycle;
      end
      if (restart_now) begin
        a_sight[p] = 0;
        a_search_from[p] = cycle + 1;
      end
      if (a_locked[p]) begin
        if (wrap(cycle - LAG - a_sched[p]) == 0) begin
          aln_marker[p] = 1'b1;
          if (sync_at(p, cycle - LAG)) a_bad[p] = 0;
          else a_bad[p]++;
          if (a_bad[p] >= 2 || (a_force_loss[p] >= 0 && cycle >= a_force_loss[p]))
            a_unlock_next[p] = 1'b1;
        end
      end else if (!restart_now && cycle - LAG >= a_search_from[p] && sync_at(p, cycle - LAG)) begin
        a_sight[p]++;
        if (a_sight[p] >= 2 + lane_extra[p]) begin
          a_locked[p] = 1'b1;
          a_label[p] = lane_label[p];
          a_sched[p] = cycle - LAG;
          a_bad[p] = 0;
          a_force_loss[p] = -1;
          a_lock_count[p]++;
          aln_marker[p] = 1'b1;
        end
      end
      aln_locked[p] = a_locked[p];
      // The label is undefined while unlocked
      aln_label[p*LABEL_W+:LABEL_W] = a_locked[p] ? LABEL_W'(a_label[p]) : LABEL_W'($urandom);
    end
  endtask

  // Reference model of the deskew, stepped once a cycle
  bit m_restart;
  bit m_t_valid;
  int m_t_sched;
  bit m_placed[PL];
  int m_placed_at[PL];
  bit m_bad[PL];
  int m_delay[PL];
  bit m_was[PL];
  bit m_show[PL];
  int m_hold[PL];
  bit m_skew_event;
  bit m_lost_event;
  int m_wait;
  logic [MARKER_BEATS-2:0] m_first_before;

  // What the scenarios look at
  int t_setter;
  int restart_count;
  int last_restart_end;
  int skew_events;
  int lost_events;
  bit aligned_before[PL];
  bit aligned_lost[PL];
  int prev_delay[PL];
  int t_changes;
  bit t_valid_before;

  task automatic model_reset();
    m_restart = 1'b1;
    m_t_valid = 1'b0;
    m_t_sched = 0;
    m_skew_event = 1'b0;
    m_lost_event = 1'b0;
    m_wait = 0;
    for (int p = 0; p < lanes; p++) begin
      m_placed[p] = 1'b0;
      m_bad[p] = 1'b0;
      m_delay[p] = 0;
      m_was[p] = 1'b0;
      m_show[p] = 1'b0;
      m_hold[p] = 0;
      a_locked[p] = 1'b0;
      a_sight[p] = 0;
      a_unlock_next[p] = 1'b0;
      a_search_from[p] = cycle;
      a_force_loss[p] = -1;
      aligned_before[p] = 1'b0;
      prev_delay[p] = 0;
    end
    m_first_before = '0;
    restart_before = 1'b1;
  endtask

  function automatic bit lane_is(input int p, input int label);
    return aln_label[p*LABEL_W+:LABEL_W] == LABEL_W'(label);
  endfunction

  task automatic model_step();
    bit expect_aligned[PL];
    bit hold_start[PL];
    bit hold_now[PL];
    int delay_now[PL];
    bit expect_range;
    bit expect_first;
    bit marker_ok[PL];
    bit placing[PL];
    int delay_new[PL];
    bit set;
    bit t_known;
    int t_sched;
    bit lost[PL];
    bit lost_any;
    bit holding;
    bit last_lost;
    bit framing_aligned;
    bit wait_over;
    bit cause;
    bit skew_any;

    // Outputs of this cycle
    expect_first = m_t_valid && wrap(cycle - (m_t_sched + S + 1)) == 0;
    check(dsk_restart == m_restart, "dsk_restart");
    check(dsk_t_valid == m_t_valid, "dsk_t_valid");
    check(dsk_marker_first == expect_first, "dsk_marker_first");
    check(dsk_marker_beat == (expect_first || |m_first_before), "dsk_marker_beat");
    check(dsk_skew_error == m_skew_event, "dsk_skew_error");
    check(dsk_lane_lost == m_lost_event, "dsk_lane_lost");
    for (int p = 0; p < lanes; p++) begin
      expect_aligned[p] = aln_locked[p] && m_placed[p] && !m_bad[p] && cycle >= m_placed_at[p] + 2;
      expect_range = aln_locked[p] && m_placed[p] && m_bad[p];
      check(dsk_out_of_range[p] == expect_range, "dsk_out_of_range of lane", p);
      delay_now[p] = m_show[p] ? (m_delay[p] & DELAY_MASK) : 0;
      check(int'(dsk_delay[p*DELAY_W+:DELAY_W]) == delay_now[p], "dsk_delay of lane", p);
    end

    // Next state
    set = 1'b0;
    for (int p = 0; p < lanes; p++) begin
      marker_ok[p] = aln_marker[p] && aln_locked[p] && !m_restart;
      if (!m_t_valid && marker_ok[p] && lane_is(p, FL)) set = 1'b1;
    end
    t_known = m_t_valid || set;
    t_sched = m_t_valid ? m_t_sched : cycle - LAG;
    holding = 1'b0;
    lost_any = 1'b0;
    framing_aligned = 1'b0;
    skew_any = 1'b0;
    for (int p = 0; p < lanes; p++) begin
      placing[p] = marker_ok[p] && !m_placed[p] && t_known;
      delay_new[p] = wrap(t_sched - (cycle - LAG) + S);
      lost[p] = m_was[p] && !aln_locked[p];
      lost_any |= lost[p];
      if (aln_locked[p] && m_placed[p] && !m_bad[p]) holding = 1'b1;
      if (placing[p] && delay_new[p] <= 2 * S) holding = 1'b1;
      if (placing[p] && delay_new[p] > 2 * S) skew_any = 1'b1;
      if (expect_aligned[p] && lane_is(p, FL)) framing_aligned = 1'b1;
    end
    last_lost = lost_any && !holding;
    wait_over = !m_restart && !framing_aligned && m_wait == WAIT - 1;
    cause = !rxs_cfg_valid || rxs_restart || last_lost || wait_over;

    // A lost lane stays aligned until its marker reaches the delay line
    // output, delay - (LAG - 1) cycles after the loss
    for (int p = 0; p < lanes; p++) begin
      hold_start[p] = lost[p] && !cause && delay_now[p] > LAG - 1;
      hold_now[p]   = hold_start[p] || m_hold[p] > 0;
      check(dsk_aligned[p] == (expect_aligned[p] || hold_now[p]), "dsk_aligned of lane", p);
    end

    m_skew_event = !cause && skew_any;
    m_lost_event = lost_any;
    m_wait = (cause || m_restart || framing_aligned) ? 0 : m_wait + 1;
    m_first_before = {m_first_before[MARKER_BEATS-3:0], expect_first};
    if (cause) begin
      m_t_valid = 1'b0;
      for (int p = 0; p < lanes; p++) begin
        m_placed[p] = 1'b0;
        m_bad[p] = 1'b0;
        m_was[p] = 1'b0;
        m_show[p] = 1'b0;
        m_hold[p] = 0;
      end
    end else begin
      if (set) begin
        m_t_valid = 1'b1;
        m_t_sched = cycle - LAG;
      end
      for (int p = 0; p < lanes; p++) begin
        m_was[p] = expect_aligned[p];
        if (hold_start[p]) m_hold[p] = delay_now[p] - (LAG - 1) - 1;
        else if (m_hold[p] > 0) m_hold[p]--;
        if (placing[p]) begin
          m_placed[p] = 1'b1;
          m_placed_at[p] = cycle;
          m_bad[p] = delay_new[p] > 2 * S;
          m_delay[p] = delay_new[p];
          m_show[p] = 1'b1;
        end else if (!aln_locked[p]) begin
          m_placed[p] = 1'b0;
          if (!hold_now[p]) begin
            m_bad[p]  = 1'b0;
            m_show[p] = 1'b0;
          end
        end
      end
    end
    m_restart = cause;
  endtask

  // Checks from the channel alone: every aligned lane's sync beat 0 leaves
  // its delay line in the cycle of dsk_marker_first, and every placed lane's
  // delay is the one its skew against the framing lane gives.
  task automatic channel_check();
    for (int p = 0; p < lanes; p++) begin
      int expected;
      if (dsk_aligned[p] && sync_at(p, a_sched[p])) begin
        check(sync_at(p, cycle - 1 - prev_delay[p]) == dsk_marker_first,
              "lane marker at its delay line output", p);
      end
      if (dsk_aligned[p] || dsk_out_of_range[p]) begin
        expected = wrap(a_sched[t_setter] - a_sched[p] + S);
        check(dsk_out_of_range[p] == (expected > 2 * S), "lane range", p);
        if (dsk_aligned[p])
          check(int'(dsk_delay[p*DELAY_W+:DELAY_W]) == expected, "lane delay from its skew", p);
      end
    end
  endtask

  // One cycle: drive the inputs, compare, advance the models
  bit restart_request;
  bit cfg_valid;
  bit in_reset;
  bit release_reset;

  task automatic step();
    bit restart_now;
    @(posedge clk);
    #1;
    cycle++;
    if (release_reset) begin
      rst_n = 1'b1;
      in_reset = 1'b0;
      release_reset = 1'b0;
      model_reset();
    end
    if (in_reset) begin
      aln_locked = '0;
      aln_marker = '0;
      rxs_restart = 1'b0;
      rxs_cfg_valid = 1'b0;
      return;
    end
    restart_now = dsk_restart;
    align_step(restart_now);
    rxs_restart = restart_request;
    rxs_cfg_valid = cfg_valid;
    restart_request = 1'b0;
    #2;
    if (dsk_t_valid && !t_valid_before) t_changes++;
    t_valid_before = dsk_t_valid;
    model_step();
    if (!dsk_t_valid) begin
      t_setter = -1;
      for (int p = 0; p < lanes; p++) begin
        if (aln_marker[p] && aln_locked[p] && lane_is(p, FL) && !restart_now) t_setter = p;
      end
    end else begin
      channel_check();
    end
    if (restart_now) restart_count++;
    if (restart_now) last_restart_end = cycle;
    if (dsk_skew_error) skew_events++;
    if (dsk_lane_lost) begin
      lost_events++;
    end
    for (int p = 0; p < lanes; p++) begin
      if (aligned_before[p] && !dsk_aligned[p] && !restart_now) aligned_lost[p] = 1'b1;
      aligned_before[p] = dsk_aligned[p];
      prev_delay[p] = int'(dsk_delay[p*DELAY_W+:DELAY_W]);
    end
    restart_before = restart_now;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic do_reset(input int cycles);
    in_reset = 1'b1;
    #2 rst_n = 1'b0;
    run(cycles);
    release_reset = 1'b1;
  endtask

  // Channel set-ups
  task automatic shuffle_labels();
    for (int p = 0; p < lanes; p++) lane_label[p] = p;
    for (int p = PL - 1; p > 0; p--) begin
      int j = $urandom_range(p, 0);
      int t = lane_label[p];
      lane_label[p] = lane_label[j];
      lane_label[j] = t;
    end
  endtask

  function automatic int lane_of(input int label);
    for (int p = 0; p < lanes; p++) if (lane_label[p] == label) return p;
    return -1;
  endfunction

  // Every lane within SKEW_WORDS of the others; wide spreads them over the
  // whole range against the framing lane
  task automatic good_channel(input bit wide, input int extra);
    int low;
    shuffle_labels();
    far_base = $urandom_range(P - 1, 0);
    low = -$urandom_range(S, 0);
    for (int p = 0; p < lanes; p++) begin
      lane_dead[p]  = 1'b0;
      lane_extra[p] = extra < 0 ? $urandom_range(1, 0) : extra;
      lane_off[p]   = wide ? $urandom_range(2 * S, 0) - S : low + $urandom_range(S, 0);
    end
    lane_off[lane_of(FL)] = 0;
    if (wide) begin
      lane_off[lane_of($urandom_range(DATA_LANES-1, 0))] = -S;
      lane_off[lane_of($urandom_range(DATA_LANES-1, 0))] = S;
    end
  endtask

  task automatic restart_at_phase(input int phase);
    while (wrap(cycle - far_base) != phase) step();
    restart_request = 1'b1;
    step();
    step();
  endtask

  function automatic int count_aligned();
    int n = 0;
    for (int p = 0; p < lanes; p++) n += dsk_aligned[p];
    return n;
  endfunction

  // Runs until every lane not in the skip mask is aligned, for at most
  // limit cycles, and returns the cycles taken from the last restart's end
  task automatic wait_aligned(input bit skip[PL], input int limit, output int taken);
    int start = cycle;
    bit done;
    taken = -1;
    while (cycle - start < limit) begin
      step();
      done = 1'b1;
      for (int p = 0; p < lanes; p++) if (!skip[p] && !dsk_aligned[p]) done = 1'b0;
      if (done) begin
        taken = cycle - last_restart_end;
        return;
      end
    end
  endtask

  bit none[PL];
  int longest_alignment;

  task automatic expect_alignment(input string name);
    int taken;
    wait_aligned(none, 6 * P, taken);
    if (taken > longest_alignment) longest_alignment = taken;
    check(taken >= 0 && taken <= FRAMING_WAIT_PERIODS * P, $sformatf(
          "%s: every lane aligned within %0d periods (took %0d cycles)",
          name,
          FRAMING_WAIT_PERIODS,
          taken
          ));
  endtask

  // Scenarios
  task automatic scenario_start();
    good_channel(1'b0, 0);
    cfg_valid = 1'b0;
    run($urandom_range(40, 5));
    check(dsk_restart == 1'b1, "restart held until the configuration arrives");
    cfg_valid = 1'b1;
    expect_alignment("start");
  endtask

  task automatic scenario_phases();
    for (int i = 0; i < 4; i++) begin
      good_channel(i % 2 == 1, 0);
      restart_at_phase((i * P) / 4 + $urandom_range(P / 4 - 1, 0));
      expect_alignment("restart at a phase");
      run(2 * P);
    end
  endtask

  // A failed lane, named in the repair set so that it carries a spare label,
  // slipped out of the window and locks a period before every other lane
  task automatic scenario_slipped();
    for (int i = 0; i < 6; i++) begin
      int slipped;
      int taken;
      int skew_before;
      int restarts_before;
      bit skip[PL];
      good_channel(i % 2 == 1, 1);
      slipped = lane_of(FIRST_SPARE_LABEL + $urandom_range(SPARE_LANES - 1, 0));
      lane_extra[slipped] = 0;
      lane_off[slipped] = (i % 3 == 0) ? -S - 1 - $urandom_range(2, 0) :
          S + 1 + $urandom_range(2, 0);
      skip = none;
      skip[slipped] = 1'b1;
      restart_at_phase($urandom_range(P - 1, 0));
      skew_before = skew_events;
      restarts_before = restart_count;
      wait_aligned(skip, 6 * P, taken);
      check(taken >= 0, "slipped lane: every good lane aligned");
      run(P);
      check(!dsk_aligned[slipped] && dsk_out_of_range[slipped], "slipped lane out of range");
      check(skew_events - skew_before == 1, "slipped lane: one skew error");
      check(restart_count == restarts_before, "slipped lane: no restart");
      check(a_lock_count[slipped] > 0, "slipped lane locked");

      // Its loss is no lane loss, and it is placed again when it relocks
      if (i < 2) begin
        int losses = a_loss_count[slipped];
        int locks = a_lock_count[slipped];
        int lost_before = lost_events;
        skew_before = skew_events;
        a_force_loss[slipped] = cycle;
        while (a_loss_count[slipped] == losses) step();
        run(2);
        check(lost_events == lost_before && !dsk_out_of_range[slipped],
              "slipped lane lost: no lane lost event");
        while (a_lock_count[slipped] == locks) step();
        run(2);
        check(dsk_out_of_range[slipped] && skew_events == skew_before + 1,
              "slipped lane relocked: out of range again");
      end
    end
  endtask

  // The last aligned lane loses lock in the cycle in which another lane is
  // placed within range: no restart
  task automatic scenario_last_lost_race();
    for (int i = 0; i < 2; i++) begin
      int framing;
      int lane;
      int marker_at;
      int restarts;
      int lost_before;
      good_channel(1'b0, 0);
      framing = lane_of(FL);
      lane = lane_of($urandom_range(DATA_LANES - 1, 0));
      for (int p = 0; p < lanes; p++) lane_dead[p] = p != framing;
      lane_off[framing] = 0;
      lane_off[lane] = 1;
      restart_at_phase($urandom_range(P - 1, 0));
      while (!dsk_aligned[framing]) step();
      run(P);
      marker_at = cycle + 3;
      while (wrap(marker_at - LAG - far_base) != 0) marker_at++;
      while (cycle < marker_at - 2) step();
      lane_dead[framing] = 1'b1;
      lane_dead[lane] = 1'b0;
      a_sight[lane] = 0;
      restarts = restart_count;
      lost_before = lost_events;
      run(P + 6);
      check(!a_locked[framing] && dsk_aligned[lane], "race: lane placed as the last one is lost");
      check(restart_count == restarts && lost_events == lost_before + 1,
            "race: one lane lost event and no restart");
    end
  endtask

  // A data lane loses lock and comes back against the same T
  task automatic scenario_relock();
    for (int i = 0; i < 3; i++) begin
      int lane;
      int delay;
      int losses;
      int changes;
      int lost_before;
      bit other_lost;
      good_channel(1'b1, 0);
      restart_at_phase($urandom_range(P - 1, 0));
      expect_alignment("relock set-up");
      lane = lane_of($urandom_range(DATA_LANES - 1, 0));
      delay = int'(dsk_delay[lane*DELAY_W+:DELAY_W]);
      losses = a_loss_count[lane];
      changes = t_changes;
      lost_before = lost_events;
      for (int p = 0; p < lanes; p++) aligned_lost[p] = 1'b0;
      lane_extra[lane]   = $urandom_range(1, 0);
      a_force_loss[lane] = cycle;
      while (a_loss_count[lane] == losses) step();
      // The lost lane stays placed until its marker leaves the delay line
      run(DELAY_STAGES + 1);
      check(lost_events == lost_before + 1, "relock: one lane lost event");
      check(!dsk_aligned[lane], "relock: lane erased after its loss");
      while (!dsk_aligned[lane] && a_loss_count[lane] == losses + 1) step();
      check(dsk_aligned[lane], "relock: lane aligned again");
      check(int'(dsk_delay[lane*DELAY_W+:DELAY_W]) == delay, "relock: same delay");
      check(t_changes == changes && dsk_t_valid, "relock: T kept");
      other_lost = 1'b0;
      for (int p = 0; p < lanes; p++) if (p != lane && aligned_lost[p]) other_lost = 1'b1;
      check(!other_lost, "relock: the other lanes stayed aligned");
    end
  endtask

  task automatic scenario_register_restart();
    good_channel(1'b0, 0);
    restart_at_phase($urandom_range(P - 1, 0));
    expect_alignment("register restart set-up");
    run($urandom_range(P, 1));
    restart_request = 1'b1;
    step();
    step();
    check(dsk_restart && !dsk_t_valid && count_aligned() == 0, "register restart");
    expect_alignment("after a register restart");
  endtask

  task automatic scenario_config_restart();
    int held;
    good_channel(1'b0, 0);
    restart_at_phase($urandom_range(P - 1, 0));
    expect_alignment("configuration restart set-up");
    cfg_valid = 1'b0;
    held = $urandom_range(3 * P, 1);
    step();
    repeat (held) begin
      step();
      check(dsk_restart && count_aligned() == 0, "restart held without configuration");
    end
    cfg_valid = 1'b1;
    expect_alignment("after the configuration returns");
  endtask

  // The far end restarts its marker schedule: every lane loses lock, and the
  // last loss restarts the lanes
  task automatic scenario_last_lost();
    int restarts;
    int last_loss;
    good_channel(1'b0, 0);
    restart_at_phase($urandom_range(P - 1, 0));
    expect_alignment("far-end restart set-up");
    restarts  = restart_count;
    far_base  = wrap(far_base + $urandom_range(P - 2 * S - 2, S + 1));
    last_loss = -1;
    while (restart_count == restarts && cycle < last_restart_end + 8 * P) begin
      step();
      if (dsk_lane_lost) last_loss = cycle;
    end
    check(restart_count == restarts + 1, "last lane lost: restart");
    check(last_loss == cycle, "last lane lost: restart with the last loss event");
    expect_alignment("after the far end restarted");
  endtask

  // The framing lane dies: the lanes restart FRAMING_WAIT_PERIODS periods
  // after its loss, and again after each restart until it returns
  task automatic scenario_framing_wait();
    int framing;
    int gone;
    int restarts;
    good_channel(1'b0, 0);
    restart_at_phase($urandom_range(P - 1, 0));
    expect_alignment("framing wait set-up");
    framing = lane_of(FL);
    lane_dead[framing] = 1'b1;
    // The wait counts from the loss, before the lost lane's hold ends
    while (aln_locked[framing]) step();
    gone = cycle;
    restarts = restart_count;
    while (restart_count == restarts && cycle < gone + 2 * WAIT) step();
    check(cycle == gone + WAIT, $sformatf(
          "framing lane gone at %0d: restart %0d cycles later", gone, cycle - gone));
    while (dsk_restart) step();
    gone = cycle;
    restarts = restart_count;
    while (restart_count == restarts && cycle < gone + 2 * WAIT) step();
    check(cycle == gone + WAIT, "no framing lane after a restart: restart again");
    check(!dsk_t_valid || dsk_restart, "no framing lane: T never set");
    lane_dead[framing] = 1'b0;
    while (dsk_restart) step();
    expect_alignment("framing lane back");
  endtask

  // Two lanes carry the framing label: the first to lock sets T and the
  // other is placed against it
  task automatic scenario_two_framing();
    for (int i = 0; i < 2; i++) begin
      int first;
      int second;
      int taken;
      good_channel(1'b0, 1);
      first = lane_of(FL);
      second = lane_of(FIRST_SPARE_LABEL);
      lane_label[second] = FL;
      if (i == 0) begin
        for (int p = 0; p < lanes; p++) lane_off[p] = $urandom_range(S, 0);
        lane_off[first]  = 0;
        lane_off[second] = $urandom_range(S, 1);
      end else begin
        lane_off[second] = S + 2;
      end
      lane_extra[second] = 0;
      restart_at_phase($urandom_range(P - 1, 0));
      while (!dsk_t_valid) step();
      check(t_setter == second, "two framing lanes: the first to lock sets T");
      wait_aligned(none, 6 * P, taken);
      if (i == 0) begin
        check(taken >= 0, "two framing lanes within range: both aligned");
      end else begin
        run(3 * P);
        check(dsk_aligned[second] && dsk_out_of_range[first] && !dsk_restart,
              "two framing lanes: the other one out of range");
      end
      lane_label[second] = FIRST_SPARE_LABEL;
    end
  endtask

  // A lane locks while T is not set and loses lock before the framing lane
  // locks: it was never aligned, so no lane lost event
  task automatic scenario_lost_waiting();
    int lane;
    int lost_before;
    int taken;
    good_channel(1'b0, 1);
    lane = lane_of($urandom_range(DATA_LANES - 1, 0));
    lane_extra[lane] = 0;
    lane_off[lane] = lane_off[lane_of(FL)] - 1;
    restart_at_phase($urandom_range(P - 1, 0));
    while (!a_locked[lane]) step();
    lost_before = lost_events;
    a_force_loss[lane] = cycle;
    lane_extra[lane] = 0;
    while (a_locked[lane]) step();
    check(!dsk_t_valid, "lane lost while waiting: T not yet set");
    run(4);
    check(lost_events == lost_before, "lane lost while waiting: no lane lost event");
    wait_aligned(none, 8 * P, taken);
    check(taken >= 0, "lane lost while waiting: every lane aligned later");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    aln_locked = '0;
    aln_marker = '0;
    aln_label = '0;
    rxs_restart = 1'b0;
    rxs_cfg_valid = 1'b0;
    cfg_valid = 1'b0;
    restart_request = 1'b0;
    for (int p = 0; p < lanes; p++) begin
      none[p] = 1'b0;
      a_lock_count[p] = 0;
      a_loss_count[p] = 0;
    end
    good_channel(1'b0, 0);
    do_reset(4);

    scenario_start();
    scenario_phases();
    scenario_slipped();
    scenario_relock();
    scenario_register_restart();
    scenario_config_restart();
    scenario_last_lost();
    scenario_last_lost_race();
    scenario_framing_wait();
    scenario_two_framing();
    scenario_lost_waiting();

    // Reset in operation
    good_channel(1'b0, 0);
    run($urandom_range(P, 1));
    do_reset(3);
    cfg_valid = 1'b0;
    run(5);
    cfg_valid = 1'b1;
    expect_alignment("after a reset");
    run(2 * P);

    $display("tb_lane_deskew: %0d cycles, %0d cycles in restart, %0d skew errors, %0d lane losses",
             cycle, restart_count, skew_events, lost_events);
    $display("tb_lane_deskew: longest alignment %0d cycles from the end of a restart (period %0d)",
             longest_alignment, P);
    $display("tb_lane_deskew: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
