// Unit testbench of the lane transmitter against a line-format model
module tb_lane_tx;

  localparam int DATA_LANES = 32;
  localparam int SPARE_LANES = 2;
`ifdef TB_FULL_PERIOD
  localparam int AM_PERIOD = 2048;
`else
  localparam int AM_PERIOD = 64;
`endif
  localparam int SKEW_WORDS = 4;
  localparam int FIFO_DEPTH = 16;

  // Line format, as the block's specification gives it
  localparam int LANE_W = 10;
  localparam int MARKER_BEATS = 4;
  localparam int PHYS_LANES = DATA_LANES + 1 + SPARE_LANES;
  localparam int FRAMING_LABEL = DATA_LANES;
  localparam int BEAT_W = DATA_LANES * LANE_W;
  localparam int PHY_W = PHYS_LANES * LANE_W;
  localparam int FIELD_W = 7;
  localparam int REPAIR_W = SPARE_LANES * FIELD_W;
  localparam logic [19:0] SYNC = 20'h86F89;
  localparam logic [9:0] TRAIN = 10'h1B5;
  localparam logic [9:0] IDLE = 10'h072;
  localparam logic [9:0] DATA = 10'h32B;
  localparam logic [9:0] DATA_SOC = 10'h28C;
  localparam logic [15:0] SEED_LOW = 16'hACF1;
  localparam int LATENCY = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic tx_in_valid = 1'b0;
  logic tx_in_ready;
  logic tx_in_soc = 1'b0;
  logic [BEAT_W-1:0] tx_in_data = '0;
  int quiet_cycles = 0;
  logic reg_tx_active = 1'b0;
  logic [REPAIR_W-1:0] reg_repair = '0;
  logic tx_pending;
  logic tx_mode;
  logic [PHY_W-1:0] phy_tx_data;

  always #5 clk = ~clk;

  acf_lane_tx #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(tx_in_valid),
      .tx_in_ready(tx_in_ready),
      .tx_in_soc(tx_in_soc),
      .tx_in_data(tx_in_data),
      .reg_tx_active(reg_tx_active),
      .reg_repair(reg_repair),
      .tx_pending(tx_pending),
      .tx_mode(tx_mode),
      .phy_tx_data(phy_tx_data)
  );

  // Random source
  `include "acf_lane_unit_rng.svh"

  // Line-format model
  typedef struct packed {
    logic active;
    logic [REPAIR_W-1:0] repair;
  } request_t;

  function automatic logic [22:0] seed_of(int label);
    return {1'b1, 6'(label), SEED_LOW};
  endfunction

  // One bit at a time: b = s[22] ^ s[17], shifted in at the bottom
  function automatic logic [9:0] prbs_word(ref logic [22:0] state);
    logic [9:0] word;
    logic bit_out;
    for (int i = 0; i < LANE_W; i++) begin
      bit_out = state[22] ^ state[17];
      state   = {state[21:0], bit_out};
      word[i] = bit_out;
    end
    return word;
  endfunction

  function automatic logic [19:0] label_word(int label);
    logic [5:0] value;
    value = 6'(label);
    return {~(^value), ^value, value, ~value, value};
  endfunction

  // Lanes in ascending order that are not failed carry labels 0 to
  // DATA_LANES; every other lane takes the next spare label in order.
  function automatic void map_labels(logic [REPAIR_W-1:0] repair, ref int labels[PHYS_LANES]);
    bit failed[PHYS_LANES];
    int next_logical;
    int next_spare;
    for (int p = 0; p < PHYS_LANES; p++) failed[p] = 0;
    for (int j = 0; j < SPARE_LANES; j++) begin
      if (repair[j*FIELD_W+6] && repair[j*FIELD_W+:6] < PHYS_LANES)
        failed[repair[j*FIELD_W+:6]] = 1;
    end
    next_logical = 0;
    for (int p = 0; p < PHYS_LANES; p++) begin
      if (!failed[p] && next_logical <= FRAMING_LABEL) begin
        labels[p] = next_logical;
        next_logical++;
      end else begin
        labels[p] = -1;
      end
    end
    next_spare = FRAMING_LABEL + 1;
    for (int p = 0; p < PHYS_LANES; p++) begin
      if (labels[p] < 0) begin
        labels[p] = next_spare;
        next_spare++;
      end
    end
  endfunction

  // Model state
  int cycle;  // cycles since reset ended, 1 in the first; 0 in reset
  request_t in_force;
  request_t sampled;
  int labels[PHYS_LANES];
  logic [22:0] prbs[PHYS_LANES];
  // Beats taken in the last cycles, the newest first
  bit taken[LATENCY];
  logic taken_soc[LATENCY];
  logic [BEAT_W-1:0] taken_data[LATENCY];

  // Line position of a cycle: the first marker's beat 0 is in cycle 4
  function automatic int line_beat(int at_cycle);
    return ((at_cycle - 4) % AM_PERIOD + AM_PERIOD) % AM_PERIOD;
  endfunction

  task automatic model_reset();
    cycle = 0;
    in_force.active = 1'b0;
    in_force.repair = '0;
    sampled = in_force;
    map_labels('0, labels);
    for (int p = 0; p < PHYS_LANES; p++) prbs[p] = seed_of(p);
    for (int i = 0; i < LATENCY; i++) taken[i] = 0;
  endtask

  // Checks and counters
  int errors;
  int checks;
  int resets;
  int changes_applied;
  int repairs_applied[SPARE_LANES+1];
  int double_changes;
  int changes_at_sample;
  int changes_after_sample;
  int changes_since_sample;
  int periods_saturated;
  int beats_taken;
  int latency_min;
  int latency_max;

  task automatic fail(string what);
    errors++;
    checks++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endtask

  task automatic check(bit ok, string what);
    if (ok) checks++;
    else fail(what);
  endtask

  // Independent latency probe: the beats taken, in order, with their cycle
  typedef struct {
    int at_cycle;
    logic soc;
    logic [BEAT_W-1:0] data;
  } sent_t;
  sent_t sent_queue[$];

  // Throughput of the current period
  int period_taken;
  bit period_saturated;

  // Stimulus settings
  int valid_percent;
  int soc_percent;
  int change_percent_near;
  int change_per_million;
  bit hold_config;
  bit revert_next;
  request_t reverted;
  int reverts;

  function automatic logic [REPAIR_W-1:0] random_repair();
    logic [REPAIR_W-1:0] repair;
    int failures;
    int lanes[SPARE_LANES];
    failures = rnd(SPARE_LANES + 1);
    for (int j = 0; j < SPARE_LANES; j++) begin
      bit unique_lane;
      do begin
        lanes[j] = rnd(PHYS_LANES);
        unique_lane = 1;
        for (int k = 0; k < j; k++) if (lanes[k] == lanes[j]) unique_lane = 0;
      end while (!unique_lane);
    end
    repair = '0;
    for (int j = 0; j < SPARE_LANES; j++) begin
      // A field that is not enabled may hold any lane number
      if (j < failures) repair[j*FIELD_W+:FIELD_W] = {1'b1, 6'(lanes[j])};
      else repair[j*FIELD_W+:FIELD_W] = {1'b0, 6'(rnd(64))};
    end
    // Enabled fields in either order
    if (rnd(2) == 1 && SPARE_LANES == 2) repair = {repair[0+:FIELD_W], repair[FIELD_W+:FIELD_W]};
    return repair;
  endfunction

  // One cycle, at the falling edge: check the outputs of this cycle against
  // the model, then drive the inputs of this cycle
  task automatic step();
    int beat;
    int next_beat;
    logic [PHY_W-1:0] expected;
    logic expected_ready;
    logic expected_pending;
    bit took;
    int failures;
    request_t previous;

    if (!rst_n) begin
      model_reset();
      check(phy_tx_data == '0, "line not zero in reset");
      check(!tx_in_ready, "ready in reset");
      check(!tx_mode, "mode ACTIVE in reset");
      sent_queue.delete();
      period_saturated = 0;
      tx_in_valid = rnd(2);
      return;
    end

    cycle++;
    beat = line_beat(cycle);

    // A marker applies the request sampled three cycles before its beat 0
    if (beat == 0) begin
      if (sampled != in_force) begin
        changes_applied++;
        failures = 0;
        for (int j = 0; j < SPARE_LANES; j++) failures += sampled.repair[j*FIELD_W+6];
        repairs_applied[failures]++;
      end
      in_force = sampled;
      map_labels(in_force.repair, labels);
      if (period_saturated) begin
        periods_saturated++;
        check(period_taken == AM_PERIOD - MARKER_BEATS, $sformatf(
              "%0d beats taken in a saturated period, expected %0d",
              period_taken,
              AM_PERIOD - MARKER_BEATS
              ));
      end
      period_saturated = in_force.active;
      period_taken = 0;
    end

    // Expected line word
    for (int p = 0; p < PHYS_LANES; p++) begin
      logic [ 9:0] word;
      logic [19:0] marker_label;
      marker_label = label_word(labels[p]);
      case (beat)
        0: word = SYNC[9:0];
        1: word = SYNC[19:10];
        2: word = marker_label[9:0];
        3: word = marker_label[19:10];
        default: begin
          logic [9:0] prbs_bits;
          prbs_bits = prbs_word(prbs[p]);
          if (labels[p] == FRAMING_LABEL) begin
            if (!in_force.active) word = TRAIN;
            else if (taken[LATENCY-1]) word = taken_soc[LATENCY-1] ? DATA_SOC : DATA;
            else word = IDLE;
          end else if (labels[p] < DATA_LANES && in_force.active && taken[LATENCY-1]) begin
            word = taken_data[LATENCY-1][labels[p]*LANE_W+:LANE_W];
          end else begin
            word = prbs_bits;
          end
        end
      endcase
      if (beat == 3) prbs[p] = seed_of(labels[p]);
      expected[p*LANE_W+:LANE_W] = word;
    end
    if (phy_tx_data !== expected) begin
      fail($sformatf("line word of cycle %0d (beat %0d)", cycle, beat));
      for (int p = 0; p < PHYS_LANES; p++)
      if (phy_tx_data[p*LANE_W+:LANE_W] !== expected[p*LANE_W+:LANE_W])
        $display(
            "  lane %0d label %0d: got %03h expected %03h",
            p,
            labels[p],
            phy_tx_data[p*LANE_W+:LANE_W],
            expected[p*LANE_W+:LANE_W]
        );
    end else begin
      checks++;
    end

    // Latency probe: a DATA or DATA_SOC symbol takes the oldest beat sent
    if (beat >= MARKER_BEATS) begin
      for (int p = 0; p < PHYS_LANES; p++) begin
        logic [9:0] symbol;
        symbol = phy_tx_data[p*LANE_W+:LANE_W];
        if (labels[p] == FRAMING_LABEL && (symbol == DATA || symbol == DATA_SOC)) begin
          if (sent_queue.size() == 0) begin
            fail("data beat on the line with none taken");
          end else begin
            sent_t sent;
            bit same;
            sent = sent_queue.pop_front();
            latency_min = cycle - sent.at_cycle < latency_min ? cycle - sent.at_cycle : latency_min;
            latency_max = cycle - sent.at_cycle > latency_max ? cycle - sent.at_cycle : latency_max;
            same = (symbol == DATA_SOC) == sent.soc;
            for (int q = 0; q < PHYS_LANES; q++)
            if (labels[q] < DATA_LANES)
              same &= phy_tx_data[q*LANE_W+:LANE_W] == sent.data[labels[q]*LANE_W+:LANE_W];
            check(same, "beat on the line differs from the beat taken");
          end
        end
      end
    end

    // Ready: registered, high only in ACTIVE for beats outside the marker
    next_beat = line_beat(cycle + LATENCY);
    expected_ready = cycle >= 2 && in_force.active && next_beat >= MARKER_BEATS;
    if (tx_in_ready !== expected_ready)
      fail($sformatf("ready %b in cycle %0d, expected %b", tx_in_ready, cycle, expected_ready));
    else checks++;
    check(tx_mode === in_force.active, "mode in force");

    // Inputs of this cycle
    tx_in_valid = rnd(100) < valid_percent;
    tx_in_soc   = rnd(100) < soc_percent;
    for (int i = 0; i < BEAT_W; i += 32) tx_in_data[i+:32] = rnd32();
    if (revert_next) begin
      // A change in the sample cycle taken back in the next one: the marker
      // still applies the sampled request
      reg_tx_active = reverted.active;
      reg_repair = reverted.repair;
      revert_next = 0;
      reverts++;
    end else if (quiet_cycles > 0) begin
      quiet_cycles--;
    end else if (!hold_config) begin
      bit near;
      near = beat >= AM_PERIOD - 6;
      if (beat == AM_PERIOD - 3 ? rnd(
              100
          ) < 2 * change_percent_near : near ? rnd(
              100
          ) < change_percent_near : rnd(
              1000000
          ) < change_per_million) begin
        previous = {reg_tx_active, reg_repair};
        case (rnd(
            4
        ))
          0: reg_tx_active = ~reg_tx_active;
          1: reg_repair = random_repair();
          2: begin
            reg_tx_active = ~reg_tx_active;
            reg_repair = random_repair();
          end
          default: reg_tx_active = rnd(5) != 0;
        endcase
        changes_since_sample++;
        if (beat == AM_PERIOD - 3) begin
          changes_at_sample++;
          revert_next = rnd(2);
          reverted = previous;
        end
        if (beat == AM_PERIOD - 2 || beat == AM_PERIOD - 1) changes_after_sample++;
      end
    end

    took = tx_in_valid && expected_ready;
    for (int i = LATENCY - 1; i > 0; i--) begin
      taken[i] = taken[i-1];
      taken_soc[i] = taken_soc[i-1];
      taken_data[i] = taken_data[i-1];
    end
    taken[0] = took;
    taken_soc[0] = tx_in_soc;
    taken_data[0] = tx_in_data;
    if (took) begin
      sent_queue.push_back('{cycle, tx_in_soc, tx_in_data});
      beats_taken++;
      if (line_beat(cycle + LATENCY) >= MARKER_BEATS) period_taken++;
    end
    if (!tx_in_valid && period_saturated) period_saturated = 0;

    // The request for the next marker is sampled in this cycle
    if (beat == AM_PERIOD - 3) begin
      sampled.active = reg_tx_active;
      sampled.repair = reg_repair;
      if (changes_since_sample >= 2) double_changes++;
      changes_since_sample = 0;
    end

    // Pending follows the inputs of this cycle, so it is checked after them
    #1;
    expected_pending = reg_tx_active != in_force.active || reg_repair != in_force.repair;
    if (beat == AM_PERIOD - 2 || beat == AM_PERIOD - 1) expected_pending |= sampled != in_force;
    if (tx_pending !== expected_pending)
      fail($sformatf("pending %b in cycle %0d, expected %b", tx_pending, cycle, expected_pending));
    else checks++;
  endtask

  initial begin
    int seed;
    int cycles;
    int reset_at[2];
    int reset_left;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = AM_PERIOD == 64 ? 40000 : 60000;
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h0101_0101 + 1);
    void'(rnd32());

    errors = 0;
    checks = 0;
    resets = 0;
    changes_applied = 0;
    for (int i = 0; i <= SPARE_LANES; i++) repairs_applied[i] = 0;
    double_changes = 0;
    changes_at_sample = 0;
    changes_after_sample = 0;
    changes_since_sample = 0;
    periods_saturated = 0;
    beats_taken = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    period_taken = 0;
    period_saturated = 0;
    valid_percent = 70;
    soc_percent = 20;
    change_percent_near = 20;
    change_per_million = 1000000 / (2 * AM_PERIOD);
    hold_config = 0;
    revert_next = 0;
    reverts = 0;
    reset_at[0] = cycles * 2 / 5 + rnd(AM_PERIOD);
    reset_at[1] = cycles * 3 / 4 + rnd(AM_PERIOD);
    reset_left = 0;
    model_reset();

    // Reset from the random start state, with the requests at their reset
    // values and held there for the first cycles, in which nothing may be
    // pending
    reg_tx_active = 1'b0;
    reg_repair = '0;
    quiet_cycles = 6;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    step();
    #2 rst_n = 1'b1;

    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);

      // Traffic phases, each a few periods long
      if (n % (4 * AM_PERIOD) == 0) begin
        case (rnd(
            4
        ))
          0: begin
            valid_percent = 100;
            hold_config   = 1;
            reg_tx_active = 1'b1;
          end
          1: begin
            valid_percent = 100;
            hold_config   = 0;
          end
          2: begin
            valid_percent = 30 + rnd(60);
            hold_config   = 0;
          end
          default: begin
            valid_percent = rnd(101);
            hold_config   = 0;
          end
        endcase
      end
      step();

      // Reset in mid-traffic, asserted between clock edges and released
      // after the falling edge
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) #2 rst_n = 1'b1;
      end else if (n == reset_at[0] || n == reset_at[1] || rnd(20 * AM_PERIOD) == 0) begin
        int offset;
        // Not on the rising edge, which is 4 after this point
        offset = 1 + rnd(8);
        if (offset == 4) offset = 3;
        #(offset) rst_n = 1'b0;
        resets++;
        reset_left = 1 + rnd(5);
      end
    end

    $display("tb_lane_tx: AM_PERIOD %0d, seed %0d, %0d cycles, %0d beats taken, %0d resets",
             AM_PERIOD, seed, cycles, beats_taken, resets);
    $display("tb_lane_tx: %0d changes applied (repairs with 0, 1, 2 lanes: %0d, %0d, %0d)",
             changes_applied, repairs_applied[0], repairs_applied[1], repairs_applied[SPARE_LANES]);
    $display(
        "tb_lane_tx: %0d markers after two or more changes, %0d changes in the sample cycle, %0d just after it",
        double_changes, changes_at_sample, changes_after_sample);
    $display("tb_lane_tx: %0d changes in the sample cycle taken back in the next", reverts);
    $display("tb_lane_tx: throughput %0d beats in each of %0d saturated periods of %0d",
             AM_PERIOD - MARKER_BEATS, periods_saturated, AM_PERIOD);
    $display("tb_lane_tx: latency from intake to line %0d to %0d cycles", latency_min, latency_max);

    // Every scenario must have happened
    check(periods_saturated > 0, "no saturated period to measure throughput");
    check(latency_min == LATENCY && latency_max == LATENCY, "latency is not 2 cycles");
    check(resets >= 2, "fewer than two resets in traffic");
    check(double_changes > 0, "no marker after two changes");
    check(changes_at_sample > 0 && changes_after_sample > 0, "no change at the sample cycle");
    check(reverts > 0, "no change taken back after the sample cycle");
    for (int i = 0; i <= SPARE_LANES; i++)
    check(repairs_applied[i] > 0, $sformatf("no repair set with %0d lanes applied", i));

    $display("tb_lane_tx: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
