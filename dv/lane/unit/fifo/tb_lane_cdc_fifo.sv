`timescale 1ns / 1ps

// Unit testbench of the receive clock-crossing FIFO with two free-running clocks
module tb_lane_cdc_fifo;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 2048;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  localparam real READ_PERIOD = 2.777;
  // Writer to reader latency budget in read cycles, from the write edge: the
  // pointer crossing and the read register
  localparam real LATENCY_BUDGET = 5.0;
  localparam real DRIFT_ALLOWANCE = 3.0;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_en = 1'b0;
  logic [FIFO_W-1:0] wr_data = '0;
  logic wr_full;
  logic rd_valid;
  logic [FIFO_W-1:0] rd_data;

  acf_lane_cdc_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) dut (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en(wr_en),
      .wr_data(wr_data),
      .wr_full(wr_full),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_data(rd_data)
  );

  // Random source, identical in every simulator
  int unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd(int range);
    int unsigned limit;
    limit = range;
    return int'(rnd32() % limit);
  endfunction

  localparam int WORDS = (FIFO_W + 31) / 32;

  function automatic logic [FIFO_W-1:0] rnd_entry(int unsigned number);
    logic [WORDS*32-1:0] entry;
    for (int i = 1; i < WORDS; i++) entry[i*32+:32] = rnd32();
    entry[31:0] = number;
    return entry[FIFO_W-1:0];
  endfunction

  // Settings
  int  ppm;
  int  marker_period;
  int  beats;
  int  resets;
  bit  gaps;
  bit  expect_full;
  real write_period;

  // Clocks. Edges are placed from each clock's own start time so that
  // rounding to the time precision never accumulates.
  bit  clocks_set = 1'b0;
  real write_phase;

  initial begin
    longint unsigned half_cycles;
    wait (clocks_set);
    half_cycles = 0;
    forever begin
      half_cycles++;
      #(READ_PERIOD * half_cycles / 2.0 - $realtime);
      rd_clk = ~rd_clk;
    end
  end

  initial begin
    longint unsigned half_cycles;
    wait (clocks_set);
    half_cycles = 0;
    #(write_phase);
    forever begin
      half_cycles++;
      #(write_phase + write_period * half_cycles / 2.0 - $realtime);
      wr_clk = ~wr_clk;
    end
  end

  // Scoreboard: entries taken by the FIFO, oldest first, with their write time
  logic [FIFO_W-1:0] sb_data[$];
  real sb_time[$];

  int errors;
  int checks;
  int written;
  int delivered;
  int dropped;
  int full_cycles;
  int peak_level;
  int resets_done;
  int first_cycle_writes;
  real latency_min;
  real latency_max;
  real last_rd_edge;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endtask

  // Writer state: the writer registers wr_en from the wr_full of the cycle
  // that ends, as the remap's write stage does. It keeps the markers' rate,
  // never more than marker_period - 4 writes in marker_period cycles.
  int unsigned next_number;
  int slot;
  int gap_pct;
  bit writing;
  bit wr_window;
  int window_edges;

  always @(posedge wr_clk) begin
    bit want;
    bit first_allowed;

    if (wr_en && !wr_window) begin
      sb_data.push_back(wr_data);
      sb_time.push_back($realtime);
      written++;
    end
    if (sb_data.size() > peak_level) peak_level = sb_data.size();

    // A reset of either side holds the write side until wr_full falls
    first_allowed = 1'b0;
    if (wr_window && wr_rst_n && rd_rst_n) begin
      window_edges++;
      if (!wr_full) begin
        checks++;
        if (window_edges > 4) fail($sformatf("wr_full fell %0d cycles after reset", window_edges));
        wr_window = 1'b0;
        first_allowed = writing;
      end
    end

    if (!wr_window && wr_full) begin
      full_cycles++;
      if (!expect_full) fail("wr_full high in a run that must never fill the FIFO");
    end

    // Traffic for the next cycle
    if (slot == 0 && rnd(2) == 0) gap_pct = (rnd(2) == 0 || !gaps) ? 0 : 5 + rnd(80);
    want = writing && slot >= MARKER_BEATS && rnd(100) >= gap_pct;
    if (first_allowed && slot >= MARKER_BEATS) begin
      want = 1'b1;
      first_cycle_writes++;
    end
    if (want && (wr_window || !wr_rst_n || !rd_rst_n)) want = 1'b0;
    if (want && wr_full) begin
      dropped++;
      want = 1'b0;
    end
    wr_en <= want;
    if (want) begin
      wr_data <= rnd_entry(next_number);
      next_number++;
    end
    slot = (slot + 1) % marker_period;
  end

  // Reader: every entry once, in order and exact, and the latency from the
  // write edge to the read edge that raised rd_valid. The first edge is not
  // checked, because it resets a random start state that began in reset
  // with no falling reset edge.
  always @(posedge rd_clk) begin
    if (last_rd_edge != 0.0) check_read();
    last_rd_edge = $realtime;
  end

  task automatic check_read();
    logic [FIFO_W-1:0] expected;
    real latency;
    if (rd_valid === 1'b1) begin
      checks++;
      if (sb_data.size() == 0) begin
        fail($sformatf("entry 0x%0h read with none outstanding", rd_data[31:0]));
      end else begin
        expected = sb_data.pop_front();
        latency  = (last_rd_edge - sb_time.pop_front()) / READ_PERIOD;
        delivered++;
        if (rd_data !== expected)
          fail($sformatf("entry 0x%0h read, 0x%0h expected", rd_data[31:0], expected[31:0]));
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
    end else if (rd_valid !== 1'b0) begin
      fail("rd_valid unknown");
    end
  endtask

  // Reset of one side alone, asserted at a random time and released on an
  // edge of its own clock. Entries held at the assertion are lost.
  task automatic lone_reset(bit write_side);
    // Between read edges, so that the flush below never meets a read
    #((1 + rnd(1387)) * 0.001);
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    sb_data.delete();
    sb_time.delete();
    wr_window = 1'b1;
    window_edges = 0;
    #0.001;
    checks++;
    if (rd_valid !== 1'b0) fail("rd_valid high in reset");
    if (wr_full !== 1'b1) fail("wr_full low in reset");
    if (write_side) begin
      repeat (1 + rnd(6)) @(posedge wr_clk);
      wr_rst_n <= 1'b1;
    end else begin
      repeat (1 + rnd(6)) @(posedge rd_clk);
      rd_rst_n <= 1'b1;
    end
    resets_done++;
  endtask

  task automatic drain(int limit);
    int cycles;
    writing = 1'b0;
    cycles  = 0;
    while ((sb_data.size() != 0 || wr_en) && cycles < limit) begin
      @(posedge rd_clk);
      cycles++;
    end
    repeat (8) @(posedge rd_clk);
    checks++;
    if (sb_data.size() != 0) fail($sformatf("%0d entries never read", sb_data.size()));
  endtask

  // Idle after a reset: nothing may come out of either side
  task automatic quiet_after_reset();
    writing = 1'b0;
    repeat (20 + rnd(20)) @(posedge rd_clk);
    checks++;
    if (wr_window) fail("write side still held after reset");
    if (sb_data.size() != 0) fail("entries outstanding after an idle reset");
    writing = 1'b1;
  endtask

  initial begin
    int  seed;
    real phase;
    int  reset_every;
    bit  write_side;
    int  full_wanted;
    int  gaps_wanted;

    // Both resets fall after time 0, so that a random start state is reset
    // at once rather than at the first clock edge
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #0.001;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    if (!$value$plusargs("period=%d", marker_period)) marker_period = AM_PERIOD;
    if (!$value$plusargs("beats=%d", beats)) beats = 100000;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("gaps=%d", gaps_wanted)) gaps_wanted = 1;
    if (!$value$plusargs("expect_full=%d", full_wanted)) full_wanted = 0;
    gaps = gaps_wanted != 0;
    expect_full = full_wanted != 0;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101 + 1);

    errors = 0;
    checks = 0;
    written = 0;
    delivered = 0;
    dropped = 0;
    full_cycles = 0;
    peak_level = 0;
    resets_done = 0;
    first_cycle_writes = 0;
    latency_min = 1.0e9;
    latency_max = 0.0;
    last_rd_edge = 0.0;
    next_number = 0;
    slot = 0;
    gap_pct = 0;
    writing = 1'b0;
    wr_window = 1'b1;
    window_edges = 0;

    // A faster write clock has a shorter period
    write_period = READ_PERIOD / (1.0 + ppm * 1.0e-6);
    phase = (rnd32() % 1000000) * 1.0e-6 * write_period;
    write_phase = phase;
    $display(
        "tb_lane_cdc_fifo: seed %0d, write clock %0d ppm (period %.3f ps, phase %.0f ps), marker period %0d, %s",
        seed, ppm, write_period * 1000.0, phase * 1000.0, marker_period,
        gaps ? "random gaps" : "no gaps");

    clocks_set = 1'b1;

    // Both resets, released in their own clocks
    #(10 * READ_PERIOD);
    @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;

    // Traffic, with each side reset alone at spread-out times
    writing = 1'b1;
    reset_every = resets > 0 ? beats / (2 * resets + 1) : beats + 1;
    write_side = 1'b1;
    while (written < beats) begin
      @(posedge rd_clk);
      if (resets_done < 2 * resets && written > (resets_done + 1) * reset_every) begin
        lone_reset(write_side);
        if (rnd(2) == 0) quiet_after_reset();
        write_side = !write_side;
      end
    end
    drain(100000);

    $display(
        "tb_lane_cdc_fifo: %0d entries written, %0d read, %0d dropped on full, %0d full cycles",
        written, delivered, dropped, full_cycles);
    $display("tb_lane_cdc_fifo: peak occupancy %0d of %0d entries", peak_level, FIFO_DEPTH);
    $display("tb_lane_cdc_fifo: write-to-read latency %.3f to %.3f read cycles", latency_min,
             latency_max);
    $display("tb_lane_cdc_fifo: %0d lone resets, %0d writes in the first cycle allowed after one",
             resets_done, first_cycle_writes);

    // Run-level checks
    checks++;
    if (delivered == 0) fail("nothing delivered");
    checks++;
    if (expect_full && (full_cycles == 0 || dropped == 0)) fail("the FIFO never filled");
    checks++;
    if (!expect_full && peak_level >= FIFO_DEPTH) fail("occupancy reached the depth");
    checks++;
    if (latency_max > LATENCY_BUDGET + (ppm != 0 ? DRIFT_ALLOWANCE : 0.0) && !expect_full)
      fail($sformatf("latency %.3f cycles over the budget", latency_max));
    checks++;
    if (ppm == 0 && latency_max - latency_min > 0.002)
      fail($sformatf(
           "latency moved from %.3f to %.3f cycles at equal frequencies", latency_min, latency_max
           ));
    checks++;
    if (resets_done != 2 * resets) fail("not every reset was applied");
    checks++;
    if (resets > 0 && first_cycle_writes == 0) fail("no write in the first cycle after a reset");

    $display("tb_lane_cdc_fifo: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
