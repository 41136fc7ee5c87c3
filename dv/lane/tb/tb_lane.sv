// Lane block top-level testbench: two ends back to back through channels

`timescale 1ns / 1fs

`include "acf_lane_tb_defs.svh"

module tb_lane;

  import acf_lane_model_pkg::*;
  import acf_lane_tb_pkg::*;

  acf_lane_if end_a ();
  acf_lane_if end_b ();

  acf_lane #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) dut_a (
      .clk(end_a.clk),
      .rst_n(end_a.rst_n),
      .tx_in_valid(end_a.tx_in_valid),
      .tx_in_ready(end_a.tx_in_ready),
      .tx_in_soc(end_a.tx_in_soc),
      .tx_in_data(end_a.tx_in_data),
      .phy_tx_data(end_a.phy_tx_data),
      .phy_rx_clk(end_a.phy_rx_clk),
      .phy_rx_rst_n(end_a.phy_rx_rst_n),
      .phy_rx_data(end_a.phy_rx_data),
      .phy_rx_err(end_a.phy_rx_err),
      .rx_out_valid(end_a.rx_out_valid),
      .rx_out_soc(end_a.rx_out_soc),
      .rx_out_data(end_a.rx_out_data),
      .rx_out_erase(end_a.rx_out_erase),
      .rx_aligned(end_a.rx_aligned),
      .irq(end_a.irq),
      .psel(end_a.psel),
      .penable(end_a.penable),
      .pwrite(end_a.pwrite),
      .paddr(end_a.paddr),
      .pwdata(end_a.pwdata),
      .pstrb(end_a.pstrb),
      .pprot(end_a.pprot),
      .prdata(end_a.prdata),
      .pready(end_a.pready),
      .pslverr(end_a.pslverr)
  );

  acf_lane #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) dut_b (
      .clk(end_b.clk),
      .rst_n(end_b.rst_n),
      .tx_in_valid(end_b.tx_in_valid),
      .tx_in_ready(end_b.tx_in_ready),
      .tx_in_soc(end_b.tx_in_soc),
      .tx_in_data(end_b.tx_in_data),
      .phy_tx_data(end_b.phy_tx_data),
      .phy_rx_clk(end_b.phy_rx_clk),
      .phy_rx_rst_n(end_b.phy_rx_rst_n),
      .phy_rx_data(end_b.phy_rx_data),
      .phy_rx_err(end_b.phy_rx_err),
      .rx_out_valid(end_b.rx_out_valid),
      .rx_out_soc(end_b.rx_out_soc),
      .rx_out_data(end_b.rx_out_data),
      .rx_out_erase(end_b.rx_out_erase),
      .rx_aligned(end_b.rx_aligned),
      .irq(end_b.irq),
      .psel(end_b.psel),
      .penable(end_b.penable),
      .pwrite(end_b.pwrite),
      .paddr(end_b.paddr),
      .pwdata(end_b.pwdata),
      .pstrb(end_b.pstrb),
      .pprot(end_b.pprot),
      .prdata(end_b.prdata),
      .pready(end_b.pready),
      .pslverr(end_b.pslverr)
  );

  acf_lane_env env;
  longint max_cycles;
  real start_b;

  // Clocks. Each phy_rx_clk is the far end's clk delayed; a delay of half a
  // period or more is taken from the inverted clock, so that every pending
  // edge stays shorter than a half period. The far clock's first level at
  // time 0 is no edge and is not followed.
  task automatic run_clock(virtual acf_lane_if v, real start);
    v.clk = 0;
    #(start);
    forever #(v.clk_period / 2.0) v.clk = ~v.clk;
  endtask

  always @(end_a.clk)
    if ($realtime > 0.0) begin
      if (end_b.rx_clk_delay < end_a.clk_period / 2.0)
        end_b.phy_rx_clk <= #(end_b.rx_clk_delay) end_a.clk;
      else end_b.phy_rx_clk <= #(end_b.rx_clk_delay - end_a.clk_period / 2.0) ~end_a.clk;
    end

  always @(end_b.clk)
    if ($realtime > 0.0) begin
      if (end_a.rx_clk_delay < end_b.clk_period / 2.0)
        end_a.phy_rx_clk <= #(end_a.rx_clk_delay) end_b.clk;
      else end_a.phy_rx_clk <= #(end_a.rx_clk_delay - end_b.clk_period / 2.0) ~end_b.clk;
    end

  // Testbench work on the edges
  always @(posedge end_a.clk) if (env != null) env.sample_end(END_A);
  always @(posedge end_b.clk) if (env != null) env.sample_end(END_B);
  always @(negedge end_a.clk) if (env != null && env.running) env.drive_end(END_A);
  always @(negedge end_b.clk) if (env != null && env.running) env.drive_end(END_B);
  always @(negedge end_a.phy_rx_clk) if (env != null && env.running) env.drive_rx(END_A);
  always @(negedge end_b.phy_rx_clk) if (env != null && env.running) env.drive_rx(END_B);

  // Watchdog
  always @(posedge end_a.clk) begin
    if (env != null && env.running && env.cycle[END_A] > max_cycles) begin
      acf_lane_log::error($sformatf(
                          "watchdog: test still running after %0d cycles", env.cycle[END_A]));
      report();
      $finish;
    end
  end

  task automatic idle_ports(virtual acf_lane_if v);
    v.rst_n = 1;
    v.phy_rx_rst_n = 1;
    v.tx_in_valid = 0;
    v.tx_in_soc = 0;
    v.tx_in_data = '0;
    v.phy_rx_data = '0;
    v.phy_rx_err = '0;
    v.psel = 0;
    v.penable = 0;
    v.pwrite = 0;
    v.paddr = '0;
    v.pwdata = '0;
    v.pstrb = '0;
    v.pprot = '0;
    v.phy_rx_clk = 0;
  endtask

  function automatic void report();
    env.print();
    $display("tb_lane: %0d passed, %0d failed", acf_lane_log::checks, acf_lane_log::errors);
    if (acf_lane_log::errors > 0) $error("%0d errors", acf_lane_log::errors);
  endfunction

  initial begin
    string name;
    int unsigned seed;
    bit known;

    idle_ports(end_a);
    idle_ports(end_b);
    if (!$value$plusargs("TEST=%s", name)) name = "lane_bringup";
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;

    env = new(end_a, end_b, seed);
    start_b = real'(env.rng.range(1, 999)) * end_b.clk_period / 1000.0;
    end_a.rx_clk_delay = real'(env.rng.range(1, 999)) * end_b.clk_period / 1000.0;
    end_b.rx_clk_delay = real'(env.rng.range(1, 999)) * end_a.clk_period / 1000.0;
    fork
      run_clock(end_a, 0.0);
      run_clock(end_b, start_b);
    join_none

    // Give reset a falling edge before the first clock edge, so that state
    // starting at random values clears
    #(end_a.clk_period / 100.0);
    end_a.rst_n = 0;
    end_b.rst_n = 0;
    $display("test %s seed %0d AM_PERIOD %0d", name, seed, AM_PERIOD);

    end_a.checks_on = 1;
    end_b.checks_on = 1;
    env.running = 1;
    acf_lane_tests_pkg::run_test(name, env, known);
    if (!known) acf_lane_tests_house_pkg::run_house_test(name, env, known);
    if (!known) acf_lane_tests_fault_pkg::run_fault_test(name, env, known);
    if (!known) acf_lane_tests_clock_pkg::run_clock_test(name, env, known);
    if (!known) acf_lane_tests_reset_pkg::run_reset_test(name, env, known);
    if (!known) acf_lane_log::error($sformatf("unknown test %s", name));
    report();
    $finish;
  end

endmodule
