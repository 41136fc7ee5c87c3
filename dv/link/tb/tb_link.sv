// Flit link layer top-level testbench: two ends back to back

`timescale 1ns / 1ps

`include "acf_link_tb_defs.svh"

`ifndef LINK_DUT
`define LINK_DUT acf_link
`endif

module tb_link;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;

  localparam real CLOCK_PERIOD = 2.778;

  logic clk;

  acf_link_end_if end_a (.clk(clk));
  acf_link_end_if end_b (.clk(clk));

  `LINK_DUT #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) dut_a (
      .clk(clk),
      .rst_n(end_a.rst_n),
      .tx_in_valid(end_a.tx_in_valid),
      .tx_in_ready(end_a.tx_in_ready),
      .tx_in_data(end_a.tx_in_data),
      .line_tx_valid(end_a.line_tx_valid),
      .line_tx_ready(end_a.line_tx_ready),
      .line_tx_sof(end_a.line_tx_sof),
      .line_tx_data(end_a.line_tx_data),
      .line_rx_valid(end_a.line_rx_valid),
      .line_rx_sof(end_a.line_rx_sof),
      .line_rx_data(end_a.line_rx_data),
      .line_rx_poison(end_a.line_rx_poison),
      .rx_out_valid(end_a.rx_out_valid),
      .rx_out_sof(end_a.rx_out_sof),
      .rx_out_data(end_a.rx_out_data),
      .link_up(end_a.link_up),
      .retrain_req(end_a.retrain_req),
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

  `LINK_DUT #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) dut_b (
      .clk(clk),
      .rst_n(end_b.rst_n),
      .tx_in_valid(end_b.tx_in_valid),
      .tx_in_ready(end_b.tx_in_ready),
      .tx_in_data(end_b.tx_in_data),
      .line_tx_valid(end_b.line_tx_valid),
      .line_tx_ready(end_b.line_tx_ready),
      .line_tx_sof(end_b.line_tx_sof),
      .line_tx_data(end_b.line_tx_data),
      .line_rx_valid(end_b.line_rx_valid),
      .line_rx_sof(end_b.line_rx_sof),
      .line_rx_data(end_b.line_rx_data),
      .line_rx_poison(end_b.line_rx_poison),
      .rx_out_valid(end_b.rx_out_valid),
      .rx_out_sof(end_b.rx_out_sof),
      .rx_out_data(end_b.rx_out_data),
      .link_up(end_b.link_up),
      .retrain_req(end_b.retrain_req),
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

  // Clock
  initial begin
    clk = 0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Test
  acf_link_env env;
  acf_link_test test;
  longint max_cycles;

  always @(posedge clk) if (env != null) env.sample();
  always @(negedge clk) if (env != null && env.running) env.drive();

  // Watchdog
  always @(posedge clk) begin
    if (env != null && env.running && env.cycle > max_cycles) begin
      acf_link_log::error($sformatf("watchdog: test still running after %0d cycles", env.cycle));
      test.report();
      $finish;
    end
  end

  task automatic idle_ports(virtual acf_link_end_if v);
    v.rst_n = 1;
    v.tx_in_valid = 0;
    v.tx_in_data = '0;
    v.line_tx_ready = 0;
    v.line_rx_valid = 0;
    v.line_rx_sof = 0;
    v.line_rx_data = '0;
    v.line_rx_poison = 0;
    v.psel = 0;
    v.penable = 0;
    v.pwrite = 0;
    v.paddr = '0;
    v.pwdata = '0;
    v.pstrb = '0;
    v.pprot = '0;
  endtask

  initial begin
    string name;
    int unsigned seed;

    idle_ports(end_a);
    idle_ports(end_b);
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("SEED=%d", seed)) seed = 1;

    env  = new(end_a, end_b, seed);
    test = create_test(name, env);
    if (test == null) test = acf_link_tests_errors_pkg::create_errors_test(name, env);
    if (test == null) test = acf_link_tests_review_pkg::create_review_test(name, env);
    if (test == null) test = acf_link_tests_house_pkg::create_house_test(name, env);
    if (test == null) test = acf_link_tests_murphi_pkg::create_murphi_test(name, env);
    if (test == null) test = acf_link_tests_restart_pkg::create_restart_test(name, env);
    if (test == null) test = acf_link_tests_cover_pkg::create_cover_test(name, env);
    if (test == null) test = acf_link_tests_replay_pkg::create_replay_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $finish;
    end
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = test.cycle_budget();
    $display("test %s seed %0d", name, seed);
    $display("build LINE_W %0d FLIT_BEATS %0d SEQ_W %0d TX_FLITS %0d RX_FLITS %0d CRC_W %0d",
             LINE_W, FLIT_BEATS, SEQ_W, TX_FLITS, RX_FLITS, CRC_W);

    // Give reset a falling edge, so that state starting at random values
    // clears before the first clock
    #(CLOCK_PERIOD / 4);
    end_a.rst_n = 0;
    end_b.rst_n = 0;
    end_a.checks_on = 1;
    end_b.checks_on = 1;
    env.running = 1;
    test.run_all();
    test.report();
    $finish;
  end

endmodule
