`timescale 1ns / 1ps

// Unit testbench of the receive clock-crossing FIFO and its reset controller
module tb_lane_cdc_fifo;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 2048;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  localparam real READ_PERIOD = 2.777;
  localparam int READ_PERIOD_PS = 2777;
  // Writer to reader latency budget in read cycles, from the write edge: the
  // pointer crossing and the read register
  localparam real LATENCY_BUDGET = 5.0;
  localparam real DRIFT_ALLOWANCE = 3.0;

  // Reset timing in edges of the clock of the side that moves. A request
  // that meets the controller still settling a move waits for it.
  localparam int CLK_SIDE_FIRST = 3;
  localparam int CLK_SIDE_LAST = 4;
  localparam int PHY_SIDE_FIRST = 2;
  localparam int PHY_SIDE_LAST = 3;
  localparam int SETTLE_EDGES = 24;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic rst_n;
  logic phy_rx_rst_n;
  wire wr_rst_n;
  wire rd_rst_n;
  logic wr_en = 1'b0;
  logic [FIFO_W-1:0] wr_data = '0;
  logic wr_full;
  logic rd_valid;
  logic [FIFO_W-1:0] rd_data;

  acf_lane_rx_reset u_rx_reset (
      .clk(rd_clk),
      .rst_n(rst_n),
      .phy_rx_clk(wr_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .rx_rst_n(rd_rst_n),
      .phy_rst_n(wr_rst_n)
  );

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

  // Random source
  `include "acf_lane_unit_rng.svh"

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
  int receive_resets;
  int block_resets;
  int lost_writes;
  int flushed;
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

    // A write taken while the read side is in reset is lost with the reset,
    // and so is one that the write side's reset meets
    if (wr_en) begin
      if (wr_rst_n && rd_rst_n) begin
        sb_data.push_back(wr_data);
        sb_time.push_back($realtime);
        written++;
      end else begin
        lost_writes++;
      end
    end
    if (sb_data.size() > peak_level) peak_level = sb_data.size();

    // The write side's reset holds the writer until wr_full falls
    if (!wr_rst_n && !wr_window) begin
      wr_window = 1'b1;
      window_edges = 0;
    end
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

    // Once the read side is in reset, its pointer returns to zero, and the
    // write side may see the FIFO full until its own reset
    if (!wr_window && wr_full && rd_rst_n) begin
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
    if (want && (wr_window || !wr_rst_n)) want = 1'b0;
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

  // The read side's reset discards every entry not yet read
  always @(negedge rd_rst_n) begin
    flushed += sb_data.size();
    sb_data.delete();
    sb_time.delete();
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

  // Reset moves. The PHY side's delay is counted in wr_clk edges from the
  // clk side's last move, so an edge in the same time step is not counted.
  int unsigned wr_edges;
  int unsigned wr_edges_at_rd_move;
  int rx_up_edges;

  always @(posedge wr_clk) wr_edges++;

  always @(rd_rst_n) wr_edges_at_rd_move = wr_edges;

  always @(posedge rd_clk) rx_up_edges <= rd_rst_n && wr_rst_n ? rx_up_edges + 1 : 0;

  // A point of the clk period, never on an edge
  task automatic random_point();
    #((1 + rnd(READ_PERIOD_PS - 2)) * 0.001);
  endtask

  // Waits for the clk side's reset to reach a level, counting clk edges
  // from the call, and checks the count when first is not zero
  task automatic clk_side(bit level, int first, int last, string cause);
    int edges;
    edges = 0;
    while (rd_rst_n !== level && edges < SETTLE_EDGES) begin
      @(posedge rd_clk);
      edges++;
      #0.001;
    end
    checks++;
    if (rd_rst_n !== level)
      fail($sformatf(
           "clk side not %s reset %0d edges after %s", level ? "out of" : "in", edges, cause));
    else if (first != 0 && (edges < first || edges > last))
      fail($sformatf(
           "clk side %s reset at edge %0d after %s", level ? "left" : "entered", edges, cause));
    if (!level) begin
      checks++;
      if (rd_valid !== 1'b0) fail("rd_valid high in reset");
    end
  endtask

  // Waits for the PHY side to follow the clk side's last move
  task automatic phy_side(bit level);
    int edges;
    while (wr_rst_n !== level && wr_edges - wr_edges_at_rd_move <= PHY_SIDE_LAST + 1) begin
      @(posedge wr_clk);
      #0.001;
    end
    edges = wr_edges - wr_edges_at_rd_move;
    checks++;
    if (wr_rst_n !== level)
      fail($sformatf(
           "PHY side not %s reset %0d edges after the clk side", level ? "out of" : "in", edges));
    else if (edges < PHY_SIDE_FIRST || edges > PHY_SIDE_LAST)
      fail($sformatf("PHY side followed the clk side at edge %0d", edges));
    if (!level) begin
      checks++;
      if (wr_full !== 1'b1) fail("wr_full low in reset");
    end
  endtask

  // Reset of the receive half by phy_rx_rst_n, at random points of the clk
  // period and in mid-traffic. Sometimes a second request follows the
  // release closely, so that it meets the controller still leaving reset.
  task automatic receive_reset();
    bit settled;

    settled = rx_up_edges >= CLK_SIDE_FIRST;
    random_point();
    phy_rx_rst_n = 1'b0;
    clk_side(1'b0, settled ? CLK_SIDE_FIRST : 0, CLK_SIDE_LAST, "phy_rx_rst_n fell");
    phy_side(1'b0);
    repeat (2 + rnd(11)) @(posedge rd_clk);

    if (rnd(2) == 0) begin
      random_point();
      phy_rx_rst_n = 1'b1;
      repeat (rnd(7)) @(posedge rd_clk);
      random_point();
      phy_rx_rst_n = 1'b0;
      repeat (SETTLE_EDGES + rnd(4)) @(posedge rd_clk);
      checks++;
      if (rd_rst_n !== 1'b0 || wr_rst_n !== 1'b0) fail("a request after a short release was lost");
    end

    random_point();
    phy_rx_rst_n = 1'b1;
    clk_side(1'b1, CLK_SIDE_FIRST, CLK_SIDE_LAST, "phy_rx_rst_n rose");
    phy_side(1'b1);
    receive_resets++;
  endtask

  // Reset of the whole block: rst_n clears both sides at once and is
  // released synchronously to clk
  task automatic block_reset();
    random_point();
    rst_n = 1'b0;
    #0.001;
    checks++;
    if (rd_rst_n !== 1'b0 || wr_rst_n !== 1'b0) fail("a side out of reset with rst_n low");
    if (rd_valid !== 1'b0) fail("rd_valid high in reset");
    if (wr_full !== 1'b1) fail("wr_full low in reset");
    repeat (1 + rnd(6)) @(posedge rd_clk);
    rst_n <= 1'b1;
    clk_side(1'b1, CLK_SIDE_FIRST, CLK_SIDE_FIRST, "rst_n rose");
    phy_side(1'b1);
    block_resets++;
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
    bit  whole_block;
    int  full_wanted;
    int  gaps_wanted;

    // Both resets fall after time 0, so that a random start state is reset
    // at once rather than at the first clock edge
    rst_n = 1'b1;
    phy_rx_rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    phy_rx_rst_n = 1'b0;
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
    receive_resets = 0;
    block_resets = 0;
    lost_writes = 0;
    flushed = 0;
    wr_edges = 0;
    wr_edges_at_rd_move = 0;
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

    // Out of reset, the receive half's request first
    #(10 * READ_PERIOD);
    random_point();
    phy_rx_rst_n = 1'b1;
    @(posedge rd_clk);
    rst_n <= 1'b1;
    clk_side(1'b1, CLK_SIDE_FIRST, CLK_SIDE_FIRST, "rst_n rose");
    phy_side(1'b1);

    // Traffic, with resets of the receive half and of the block in turn at
    // spread-out times
    writing = 1'b1;
    reset_every = resets > 0 ? beats / (2 * resets + 1) : beats + 1;
    whole_block = 1'b0;
    while (written < beats) begin
      @(posedge rd_clk);
      if (resets_done < 2 * resets && written > (resets_done + 1) * reset_every) begin
        if (whole_block) block_reset();
        else receive_reset();
        resets_done++;
        if (rnd(2) == 0) quiet_after_reset();
        whole_block = !whole_block;
      end
    end
    drain(100000);

    $display(
        "tb_lane_cdc_fifo: %0d entries written, %0d read, %0d dropped on full, %0d full cycles",
        written, delivered, dropped, full_cycles);
    $display("tb_lane_cdc_fifo: peak occupancy %0d of %0d entries", peak_level, FIFO_DEPTH);
    $display("tb_lane_cdc_fifo: write-to-read latency %.3f to %.3f read cycles", latency_min,
             latency_max);
    $display(
        "tb_lane_cdc_fifo: %0d resets of the receive half and %0d of the block, %0d entries discarded, %0d writes lost in reset",
        receive_resets, block_resets, flushed, lost_writes);
    $display("tb_lane_cdc_fifo: %0d writes in the first cycle allowed after a reset",
             first_cycle_writes);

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
    if (resets_done != 2 * resets || receive_resets != resets || block_resets != resets)
      fail("not every reset was applied");
    checks++;
    if (resets > 0 && first_cycle_writes == 0) fail("no write in the first cycle after a reset");

    $display("tb_lane_cdc_fifo: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
