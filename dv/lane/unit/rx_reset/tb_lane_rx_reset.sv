`timescale 1ns / 1ps

// Unit testbench of the receive reset controller, with a model of what each
// synchronizer may sample
module tb_lane_rx_reset;

  localparam real CLK_PERIOD = 2.777;
  // A flop's output that changes at an edge is not seen by an edge of the
  // other clock at the same instant, so its change is filed just after it.
  // The offset is below the time precision, so no event falls between.
  localparam real AFTER = 0.0001;
  localparam int EDGES_KEPT = 8;

  logic clk = 1'b0;
  logic phy_rx_clk = 1'b0;
  logic rst_n;
  logic phy_rx_rst_n;
  wire  rx_rst_n;
  wire  phy_rst_n;

  acf_lane_rx_reset dut (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_clk(phy_rx_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .rx_rst_n(rx_rst_n),
      .phy_rst_n(phy_rst_n)
  );

  // Random source
  `include "acf_lane_unit_rng.svh"

  function automatic real rnd_fraction();
    return (rnd32() % 1000) * 0.001;
  endfunction

  // Settings
  int  ppm;
  int  phy_percent;
  int  pulses;
  int  reset_every;
  int  stops;
  real phy_period;
  real clk_phase;
  real phy_phase;

  // Clocks. Edges are placed from each clock's own start time so that
  // rounding to the time precision never accumulates. phy_rx_clk holds its
  // level while phy_stopped is set and restarts with a new phase.
  bit  clocks_set = 1'b0;
  bit  phy_stopped = 1'b0;

  initial begin
    longint unsigned half_cycles;
    wait (clocks_set);
    #(clk_phase);
    half_cycles = 0;
    forever begin
      half_cycles++;
      #(clk_phase + CLK_PERIOD * half_cycles / 2.0 - $realtime);
      clk = ~clk;
    end
  end

  initial begin
    longint unsigned half_cycles;
    real start;
    wait (clocks_set);
    #(phy_phase);
    start = $realtime;
    half_cycles = 0;
    forever begin
      if (phy_stopped) begin
        wait (!phy_stopped);
        start = $realtime;
        half_cycles = 0;
      end
      half_cycles++;
      #(start + phy_period * half_cycles / 2.0 - $realtime);
      phy_rx_clk = ~phy_rx_clk;
    end
  end

  // Results
  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $realtime, what);
  endtask

  // Level histories. Each holds the changes of one level as a synchronizer
  // sees it, and reads as its first entry before that entry's time, because
  // the synchronizer was cleared then. request_seen is phy_rx_rst_n, held
  // low while rst_n is; rx_seen and phy_seen are the two outputs.
  typedef struct {
    real at;
    bit  level;
  } change_t;

  change_t request_seen[$];
  change_t rx_seen[$];
  change_t phy_seen[$];

  function automatic bit level_at(const ref change_t history[$], input real at);
    bit level;
    level = history[0].level;
    foreach (history[i]) if (history[i].at <= at) level = history[i].level;
    return level;
  endfunction

  // Whether the level may be, or must be, value when sampled by the edge
  // that closes a window from..to
  function automatic bit may_be(const ref change_t history[$], input bit value, input real from,
                                input real to);
    if (level_at(history, from) == value) return 1'b1;
    foreach (history[i])
    if (history[i].at > from && history[i].at <= to && history[i].level == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit must_be(const ref change_t history[$], input bit value, input real from,
                                 input real to);
    return !may_be(history, !value, from, to);
  endfunction

  function automatic void trim(ref change_t history[$], input real oldest);
    while (history.size() > 1 && history[1].at < oldest) void'(history.pop_front());
  endfunction

  function automatic void restart(ref change_t history[$], input real at);
    history.delete();
    history.push_back('{at, 1'b0});
  endfunction

  // Edges of each clock
  real clk_edges[$];
  real phy_edges[$];
  longint unsigned clk_count;
  longint unsigned phy_count;

  // Clock and reset state of the model
  bit started = 1'b0;
  bit rx_last;
  bit phy_last;
  bit clk_judge;
  bit phy_judge;
  int since_release;
  real release_at;
  real first_after_release;

  // A request seen while the clk side is up and the PHY side may not be
  // seen out yet is kept, surely or possibly
  bit pending_must;
  bit pending_may;

  // Per-event timing, counted in edges: of clk at or after the request
  // changed, and of phy_rx_clk after the clk side moved
  longint unsigned request_fall_count;
  longint unsigned request_rise_count;
  bit fall_timed;
  bit rise_timed;
  longint unsigned rx_move_count;
  bit rx_move_timed;
  int entry_hist[16];
  int release_hist[16];
  int follow_hist[16];

  // Scenario counts
  int pulses_done;
  int short_pulses;
  int while_leaving;
  int resets_done;
  int stops_done;
  int entries;
  int releases;
  int third_edge_releases;
  int follows;

  function automatic longint unsigned clk_edges_before_now();
    // An edge at this instant may or may not sample a change made now
    if (clk_edges.size() != 0 && clk_edges[$] == $realtime) return clk_count - 1;
    return clk_count;
  endfunction

  // Steady when a level has not changed for four edges, so that the other
  // side's synchronizer shows it
  function automatic bit steady(const ref change_t history[$], input real since);
    return history[$].at <= since;
  endfunction

  // clk side: judge the move made at the edge before this one, against the
  // window of the synchronizers that fed it
  task automatic judge_clk_edge(bit old_level, bit new_level);
    real from;
    real to;
    bit  can_move;
    bit  must_move;
    from = clk_edges[$-4];
    to   = clk_edges[$-3];
    checks++;
    if (old_level) begin
      can_move = (may_be(request_seen, 1'b0, from, to) || pending_may || pending_must) &&
          may_be(phy_seen, 1'b1, from, to);
      must_move = (must_be(request_seen, 1'b0, from, to) || pending_must) &&
          must_be(phy_seen, 1'b1, from, to);
      if (!new_level) begin
        entries++;
        if (!can_move)
          fail("clk side entered reset with no request seen, or with the PHY side not seen out");
        pending_must = 1'b0;
        pending_may  = 1'b0;
      end else begin
        if (must_move) fail("clk side stayed up with a request seen and the PHY side seen out");
        if (must_be(phy_seen, 1'b1, from, to)) begin
          pending_must = 1'b0;
          pending_may  = 1'b0;
        end else begin
          pending_must |= must_be(request_seen, 1'b0, from, to);
          pending_may |= may_be(request_seen, 1'b0, from, to);
        end
      end
    end else begin
      can_move  = may_be(request_seen, 1'b1, from, to) && may_be(phy_seen, 1'b0, from, to);
      must_move = must_be(request_seen, 1'b1, from, to) && must_be(phy_seen, 1'b0, from, to);
      // After rst_n the synchronizers start from a steady request, so the
      // clk side leaves reset at exactly the third edge
      if (since_release - 1 == 3 && must_be(
              request_seen, 1'b1, release_at + AFTER, first_after_release
          )) begin
        must_move = 1'b1;
        if (new_level) third_edge_releases++;
      end
      if (new_level) begin
        releases++;
        if (!can_move)
          fail(
              "clk side left reset with no release seen, or before the PHY side was seen in reset");
      end else if (must_move) begin
        fail("clk side stayed in reset with the request released and the PHY side seen in reset");
      end
    end
  endtask

  // PHY side: a synchronizer of rx_rst_n, so after each edge it shows a
  // level that rx_rst_n had in the window before the edge
  task automatic judge_phy_edge(bit old_level, bit new_level);
    checks++;
    if (!may_be(rx_seen, new_level, phy_edges[$-3], phy_edges[$-2]))
      fail($sformatf(
           "PHY side %s reset with the clk side %s",
           new_level ? "left" : "entered",
           new_level ? "in reset" : "out of reset"
           ));
    if (new_level != old_level) follows++;
  endtask

  always @(posedge clk) begin
    clk_edges.push_back($realtime);
    if (clk_edges.size() > EDGES_KEPT) void'(clk_edges.pop_front());
    clk_count++;
    if (started) begin
      if (rst_n) since_release++;
      if (since_release == 1) first_after_release = $realtime;
      if (clk_judge && rst_n && clk_edges.size() >= 5) judge_clk_edge(rx_last, rx_rst_n);
      clk_judge = rst_n;
      rx_last   = rx_rst_n;
      trim(request_seen, clk_edges[0]);
      trim(phy_seen, clk_edges[0]);
    end
  end

  always @(posedge phy_rx_clk) begin
    phy_edges.push_back($realtime);
    if (phy_edges.size() > EDGES_KEPT) void'(phy_edges.pop_front());
    phy_count++;
    if (started) begin
      if (phy_judge && rst_n && phy_edges.size() >= 4) judge_phy_edge(phy_last, phy_rst_n);
      phy_judge = rst_n;
      phy_last  = phy_rst_n;
      trim(rx_seen, phy_edges[0]);
    end
  end

  // Each output moves only at an edge of its own clock, except when rst_n
  // clears it
  always @(rx_rst_n) begin
    int index;
    if (started) begin
      checks++;
      if (rx_rst_n !== 1'b0 && rx_rst_n !== 1'b1) fail("rx_rst_n unknown");
      else if (!rst_n && rx_rst_n) fail("rx_rst_n rose while rst_n was low");
      else if (rst_n && (clk_edges.size() == 0 || clk_edges[$] != $realtime))
        fail("rx_rst_n changed between clk edges");
      if (rst_n) begin
        rx_seen.push_back('{$realtime + AFTER, rx_rst_n});
        rx_move_count = phy_count;
        rx_move_timed = 1'b1;
        if (!rx_rst_n && fall_timed) begin
          index = int'(clk_count - request_fall_count);
          entry_hist[index>15?15 : index]++;
          checks++;
          if (index < 3 || index > 4)
            fail($sformatf("clk side entered reset at edge %0d after the request", index));
        end
        if (rx_rst_n && rise_timed) begin
          index = int'(clk_count - request_rise_count);
          release_hist[index>15?15 : index]++;
          checks++;
          if (index < 3 || index > 4)
            fail($sformatf("clk side left reset at edge %0d after the release", index));
        end
        fall_timed = 1'b0;
        rise_timed = 1'b0;
      end
    end
  end

  always @(phy_rst_n) begin
    int index;
    if (started) begin
      checks++;
      if (phy_rst_n !== 1'b0 && phy_rst_n !== 1'b1) fail("phy_rst_n unknown");
      else if (!rst_n && phy_rst_n) fail("phy_rst_n rose while rst_n was low");
      else if (rst_n && (phy_edges.size() == 0 || phy_edges[$] != $realtime))
        fail("phy_rst_n changed between phy_rx_clk edges");
      if (rst_n) begin
        phy_seen.push_back('{$realtime + AFTER, phy_rst_n});
        if (rx_move_timed) begin
          index = int'(phy_count - rx_move_count);
          follow_hist[index>15?15 : index]++;
          checks++;
          if (index < 2 || index > 3)
            fail($sformatf("PHY side followed the clk side at phy_rx_clk edge %0d", index));
        end
        rx_move_timed = 1'b0;
      end
    end
  end

  // Requests, timed when the receive half has been steady for four clk
  // edges, so that both synchronizers show it
  always @(phy_rx_rst_n) begin
    if (started && rst_n) begin
      if (!phy_rx_rst_n) begin
        request_fall_count = clk_edges_before_now();
        fall_timed = rx_rst_n && phy_rst_n && clk_edges.size() >= 5 &&
            steady(phy_seen, clk_edges[$-4]) && steady(rx_seen, clk_edges[$-4]) &&
            steady(request_seen, clk_edges[$-4]) && !pending_may && !pending_must;
        rise_timed = 1'b0;
        if (rx_rst_n && !phy_rst_n) while_leaving++;
      end else begin
        request_rise_count = clk_edges_before_now();
        rise_timed = !rx_rst_n && !phy_rst_n && clk_edges.size() >= 5 &&
            steady(phy_seen, clk_edges[$-4]) && steady(rx_seen, clk_edges[$-4]) &&
            steady(request_seen, clk_edges[$-4]);
        fall_timed = 1'b0;
      end
      request_seen.push_back('{$realtime, phy_rx_rst_n});
    end
  end

  // rst_n clears both sides at once and restarts every synchronizer
  always @(negedge rst_n) begin
    if (started) begin
      restart(request_seen, $realtime);
      restart(rx_seen, $realtime);
      restart(phy_seen, $realtime);
      pending_must = 1'b0;
      pending_may = 1'b0;
      clk_judge = 1'b0;
      phy_judge = 1'b0;
      fall_timed = 1'b0;
      rise_timed = 1'b0;
      rx_move_timed = 1'b0;
      #0.001;
      checks++;
      if (!rst_n && (rx_rst_n !== 1'b0 || phy_rst_n !== 1'b0))
        fail("rst_n did not clear both sides at once");
    end
  end

  always @(posedge rst_n) begin
    if (started) begin
      since_release = 0;
      release_at = $realtime;
      request_seen.push_back('{$realtime + AFTER, phy_rx_rst_n});
    end
  end

  // Stimulus
  bit driving = 1'b1;

  task automatic request_pulse();
    int gap;
    int low;
    gap = rnd(2) == 0 ? 1 + rnd(16) : 1 + rnd(60);
    low = rnd(4) == 0 ? 1 + rnd(3) : 1 + rnd(60);
    #((gap + (rnd(2) == 0 ? 0.0 : rnd_fraction())) * CLK_PERIOD);
    phy_rx_rst_n = 1'b0;
    pulses_done++;
    if (low < 2) short_pulses++;
    #((low + (rnd(2) == 0 ? 0.0 : rnd_fraction())) * CLK_PERIOD);
    phy_rx_rst_n = 1'b1;
  endtask

  initial begin : reset_driver
    wait (clocks_set);
    #(20 * CLK_PERIOD);
    while (reset_every > 0 && driving) begin
      #((1 + rnd(2 * reset_every) + rnd_fraction()) * CLK_PERIOD);
      if (!driving) break;
      rst_n = 1'b0;
      resets_done++;
      // Count edges from after the fall, which may land on an edge
      #0.001;
      repeat (1 + rnd(60)) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Stops of phy_rx_clk, half of them just after a request so that the
  // PHY side cannot follow the clk side into reset
  initial begin : stop_driver
    wait (clocks_set);
    while (stops_done < stops && driving) begin
      if (rnd(2) == 0) begin
        @(negedge phy_rx_rst_n);
        repeat (rnd(8)) @(posedge clk);
      end else begin
        repeat (1 + rnd(400)) @(posedge clk);
      end
      if (!driving) break;
      phy_stopped = 1'b1;
      stops_done++;
      #((20 + rnd(300) + rnd_fraction()) * CLK_PERIOD);
      phy_stopped = 1'b0;
    end
  end

  initial begin
    int seed;
    int ppm_given;
    int leaving_wanted;

    // rst_n falls after time 0, so that a random start state is cleared at
    // once rather than at the first clock edge
    rst_n = 1'b1;
    phy_rx_rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101 + 1);
    ppm_given = $value$plusargs("ppm=%d", ppm);
    if (!ppm_given) ppm = rnd(2001) - 1000;
    if (!$value$plusargs("phy_percent=%d", phy_percent)) phy_percent = 0;
    if (!$value$plusargs("pulses=%d", pulses)) pulses = 5000;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 400;
    if (!$value$plusargs("stops=%d", stops)) stops = 0;
    if (!$value$plusargs("leaving=%d", leaving_wanted)) leaving_wanted = 1;

    // A faster phy_rx_clk has a shorter period
    phy_period = phy_percent > 0 ? CLK_PERIOD * phy_percent / 100.0 :
        CLK_PERIOD / (1.0 + ppm * 1.0e-6);
    clk_phase = rnd_fraction() * CLK_PERIOD;
    phy_phase = rnd_fraction() * phy_period;
    $display(
        "tb_lane_rx_reset: seed %0d, phy_rx_clk period %.3f ps (%s), phases %.0f and %.0f ps, %0d pulses, rst_n about every %0d cycles, %0d stops",
        seed, phy_period * 1000.0, phy_percent > 0 ? $sformatf("%0d%% of clk", phy_percent)
        : $sformatf("%0d ppm", ppm), clk_phase * 1000.0, phy_phase * 1000.0, pulses, reset_every,
        stops);

    errors = 0;
    checks = 0;
    clk_count = 0;
    phy_count = 0;
    pending_must = 1'b0;
    pending_may = 1'b0;
    clk_judge = 1'b0;
    phy_judge = 1'b0;
    fall_timed = 1'b0;
    rise_timed = 1'b0;
    rx_move_timed = 1'b0;
    since_release = 0;
    restart(request_seen, $realtime);
    restart(rx_seen, $realtime);
    restart(phy_seen, $realtime);
    started = 1'b1;
    #0.001;
    checks++;
    if (rx_rst_n !== 1'b0 || phy_rst_n !== 1'b0) fail("rst_n did not clear both sides at once");

    clocks_set = 1'b1;
    #(10 * CLK_PERIOD);
    @(posedge clk);
    rst_n <= 1'b1;

    // Requests, with rst_n and clock stops at their own random times
    while (pulses_done < pulses) request_pulse();

    // Quiet end: everything released and both clocks running, so both sides
    // must come out of reset
    driving = 1'b0;
    wait (!phy_stopped);
    if (!rst_n) @(posedge rst_n);
    repeat (20) @(posedge phy_rx_clk);
    repeat (20) @(posedge clk);
    checks++;
    if (rx_rst_n !== 1'b1 || phy_rst_n !== 1'b1) fail("receive half still in reset at the end");

    $display(
        "tb_lane_rx_reset: %0d requests (%0d under two cycles, %0d while the PHY side was leaving), %0d rst_n pulses, %0d clock stops",
        pulses_done, short_pulses, while_leaving, resets_done, stops_done);
    $display(
        "tb_lane_rx_reset: %0d entries, %0d releases (%0d at the third edge after rst_n), %0d moves of the PHY side",
        entries, releases, third_edge_releases, follows);
    $display("tb_lane_rx_reset: entry at clk edge 3: %0d, 4: %0d; release at 3: %0d, 4: %0d",
             entry_hist[3], entry_hist[4], release_hist[3], release_hist[4]);
    $display("tb_lane_rx_reset: PHY side followed at phy_rx_clk edge 2: %0d, 3: %0d",
             follow_hist[2], follow_hist[3]);
    $display(
        "tb_lane_rx_reset: cover hits: request while leaving %0d, short request kept %0d, clock stopped in reset %0d, two-cycle request %0d",
        dut.u_rx_reset_chk.request_while_leaving_hits, dut.u_rx_reset_chk.short_request_kept_hits,
        dut.u_rx_reset_chk.phy_clock_stopped_hits, dut.u_rx_reset_chk.two_cycle_request_hits);

    // Run-level checks
    checks++;
    if (entries == 0 || releases == 0 || follows == 0) fail("the receive half never moved");
    checks++;
    if (entry_hist[3] + entry_hist[4] == 0 || release_hist[3] + release_hist[4] == 0)
      fail("no entry or release was timed");
    checks++;
    if (reset_every > 0 && (resets_done == 0 || third_edge_releases == 0))
      fail("rst_n was never pulsed with the request steady");
    checks++;
    if (stops_done != stops) fail("not every clock stop was made");
    checks++;
    if (dut.u_rx_reset_chk.two_cycle_request_hits == 0) fail("no two-cycle request while up");
    checks++;
    if (leaving_wanted != 0 && dut.u_rx_reset_chk.request_while_leaving_hits == 0)
      fail("no request came while the PHY side was leaving reset");
    checks++;
    if (leaving_wanted != 0 && dut.u_rx_reset_chk.short_request_kept_hits == 0)
      fail("no request was gone before the PHY side was out");
    checks++;
    if (stops > 0 && dut.u_rx_reset_chk.phy_clock_stopped_hits == 0)
      fail("phy_rx_clk was never stopped with the clk side in reset");

    $display("tb_lane_rx_reset: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
