// acf_top over the synthesized netlist, so the RTL testbenches run unchanged

`timescale 1ns / 1ps

module acf_top #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire rx_in_valid,
    input wire rx_in_soc,
    input wire [SYM_W*LANES-1:0] rx_in_data,
    input wire [LANES-1:0] rx_in_erase,
    output wire rx_out_valid,
    output wire rx_out_soc,
    output wire [SYM_W*LANES-1:0] rx_out_data,
    output wire rx_out_poison,
    output wire rx_sts_valid,
    output wire rx_sts_uncorr,
    output wire rx_sts_detect,
    output wire rx_sts_cut,
    output wire [$clog2(2*T_MAX+1)-1:0] rx_sts_symbols,
    output wire [$clog2(2*T_MAX*SYM_W+1)-1:0] rx_sts_bits,
    output wire [$clog2(2*T_MAX+2)-1:0] rx_sts_erasures,
    input wire tx_in_valid,
    input wire tx_in_soc,
    input wire [SYM_W*LANES-1:0] tx_in_data,
    output wire tx_out_valid,
    output wire tx_out_soc,
    output wire [SYM_W*LANES-1:0] tx_out_data,
    output wire tx_out_cut,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr
);

  // The netlist holds the default build only, so we stop at time zero on any
  // other parameter set.
  initial begin
    if (SYM_W != 10 || LANES != 32 || T_MAX != 15 || N_MAX != 544 || FIELD_POLY != 'h409 ||
        FCR != 0 || ERASURE_EN != 1 || ENCODER_EN != 1 || DETECT_EN != 1 || HISTOGRAM_EN != 1)
      $fatal(1, "acf_top: the netlist is the default build, these parameters are another");
  end

  // The netlist's own top is renamed when it is copied to the build folder
  acf_top_netlist netlist (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(rx_in_data),
      .rx_in_erase(rx_in_erase),
      .rx_out_valid(rx_out_valid),
      .rx_out_soc(rx_out_soc),
      .rx_out_data(rx_out_data),
      .rx_out_poison(rx_out_poison),
      .rx_sts_valid(rx_sts_valid),
      .rx_sts_uncorr(rx_sts_uncorr),
      .rx_sts_detect(rx_sts_detect),
      .rx_sts_cut(rx_sts_cut),
      .rx_sts_symbols(rx_sts_symbols),
      .rx_sts_bits(rx_sts_bits),
      .rx_sts_erasures(rx_sts_erasures),
      .tx_in_valid(tx_in_valid),
      .tx_in_soc(tx_in_soc),
      .tx_in_data(tx_in_data),
      .tx_out_valid(tx_out_valid),
      .tx_out_soc(tx_out_soc),
      .tx_out_data(tx_out_data),
      .tx_out_cut(tx_out_cut),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

endmodule
