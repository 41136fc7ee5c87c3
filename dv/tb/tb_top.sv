// Accordion-FEC top-level testbench

`timescale 1ns / 1ps

`include "acf_tb_defs.svh"

module tb;

  import acf_tb_pkg::*;
  import acf_top_tests_pkg::*;

  localparam real CLOCK_PERIOD = 2.778;

  logic clk;

  acf_rx_in_if rx_in_if (.clk(clk));
  acf_rx_out_if rx_out_if (.clk(clk));
  acf_tx_if tx_if (.clk(clk));
  acf_apb_if apb_if (.clk(clk));

  acf_top #(
      .SYM_W(`ACF_SYM_W),
      .LANES(`ACF_LANES),
      .T_MAX(`ACF_T_MAX),
      .N_MAX(`ACF_N_MAX),
      .FIELD_POLY(`ACF_FIELD_POLY),
      .FCR(`ACF_FCR),
      .ERASURE_EN(`ACF_ERASURE_EN),
      .ENCODER_EN(`ACF_ENCODER_EN),
      .DETECT_EN(`ACF_DETECT_EN),
      .HISTOGRAM_EN(`ACF_HISTOGRAM_EN)
  ) dut (
      .clk(clk),
      .rst_n(rx_in_if.rst_n),
      .rx_in_valid(rx_in_if.valid),
      .rx_in_soc(rx_in_if.soc),
      .rx_in_data(rx_in_if.data),
      .rx_in_erase(rx_in_if.erase),
      .rx_out_valid(rx_out_if.valid),
      .rx_out_soc(rx_out_if.soc),
      .rx_out_data(rx_out_if.data),
      .rx_out_poison(rx_out_if.poison),
      .rx_sts_valid(rx_out_if.sts_valid),
      .rx_sts_uncorr(rx_out_if.sts_uncorr),
      .rx_sts_detect(rx_out_if.sts_detect),
      .rx_sts_cut(rx_out_if.sts_cut),
      .rx_sts_symbols(rx_out_if.sts_symbols),
      .rx_sts_bits(rx_out_if.sts_bits),
      .rx_sts_erasures(rx_out_if.sts_erasures),
      .tx_in_valid(tx_if.in_valid),
      .tx_in_soc(tx_if.in_soc),
      .tx_in_data(tx_if.in_data),
      .tx_out_valid(tx_if.out_valid),
      .tx_out_soc(tx_if.out_soc),
      .tx_out_data(tx_if.out_data),
      .tx_out_cut(tx_if.out_cut),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(apb_if.prdata),
      .pready(apb_if.pready),
      .pslverr(apb_if.pslverr)
  );

  acf_tb_port_cover port_cover (
      .clk(clk),
      .rst_n(rx_in_if.rst_n),
      .rx_in_valid(rx_in_if.valid),
      .rx_in_soc(rx_in_if.soc),
      .rx_in_erase(rx_in_if.erase),
      .rx_out_valid(rx_out_if.valid),
      .rx_out_soc(rx_out_if.soc),
      .tx_in_valid(tx_if.in_valid),
      .tx_in_soc(tx_if.in_soc),
      .tx_out_valid(tx_if.out_valid),
      .tx_out_soc(tx_if.out_soc),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pready(apb_if.pready)
  );

  // Clock
  initial begin
    clk = 0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Test
  acf_env env;
  acf_test test;
  longint cycle = 0;
  longint max_cycles;
  bit running = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (running) env.mon.sample(rx_in_if.rst_n !== 1'b1, cycle);
  end

  // Watchdog
  always @(posedge clk) begin
    if (running && cycle > max_cycles) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    string name;
    int unsigned seed;
    int words;

    rx_in_if.rst_n = 1;
    rx_in_if.valid = 0;
    rx_in_if.soc = 0;
    rx_in_if.data = '0;
    rx_in_if.erase = '0;
    tx_if.in_valid = 0;
    tx_if.in_soc = 0;
    tx_if.in_data = '0;
    apb_if.psel = 0;
    apb_if.penable = 0;
    apb_if.pwrite = 0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;

    if (!$value$plusargs("TEST=%s", name)) name = "uc1_random";
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("WORDS=%d", words)) words = 0;

    env  = new(rx_in_if, rx_out_if, tx_if, apb_if, seed, words);
    test = create_test(name, env);
    if (test == null) test = acf_top_tests_modes_pkg::create_modes_test(name, env);
    if (test == null) test = acf_top_tests_stress_pkg::create_stress_test(name, env);
    if (test == null) test = acf_top_tests_replay_pkg::create_replay_test(name, env);
    if (test == null) test = acf_top_tests_cover_pkg::create_cover_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $finish;
    end
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = test.cycle_budget();
    $display("test %s seed %0d build FCR=%0d erasure=%0d encoder=%0d detect=%0d histogram=%0d",
             name, seed, FCR, ERASURE_EN, ENCODER_EN, DETECT_EN, HISTOGRAM_EN);

    // Give reset a falling edge, because registers that start at random
    // values would otherwise wait for the first clock to clear.
    #(CLOCK_PERIOD / 4);
    rx_in_if.rst_n = 0;
    running = 1;
    test.reset_dut(4);
    test.run();
    test.report();
    $finish;
  end

endmodule
