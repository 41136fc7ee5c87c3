// acf_link over the synthesized netlist, so the link testbenches run unchanged

`timescale 1ns / 1ps

module acf_link #(
    parameter integer LINE_W = 320,
    parameter integer FLIT_BEATS = 8,
    parameter integer SEQ_W = 10,
    parameter integer TX_FLITS = 128,
    parameter integer RX_FLITS = 64,
    parameter integer CRC_W = 64,
    parameter [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693
) (
    input wire clk,
    input wire rst_n,
    input wire tx_in_valid,
    output wire tx_in_ready,
    input wire [LINE_W-1:0] tx_in_data,
    output wire line_tx_valid,
    input wire line_tx_ready,
    output wire line_tx_sof,
    output wire [LINE_W-1:0] line_tx_data,
    input wire line_rx_valid,
    input wire line_rx_sof,
    input wire [LINE_W-1:0] line_rx_data,
    input wire line_rx_poison,
    output wire rx_out_valid,
    output wire rx_out_sof,
    output wire [2*LINE_W-1:0] rx_out_data,
    output wire link_up,
    output wire retrain_req,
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

  // The netlist holds the default size only, so we stop at time zero on any
  // other parameter set (the formal size, say).
  initial begin
    if (LINE_W != 320 || FLIT_BEATS != 8 || SEQ_W != 10 || TX_FLITS != 128 || RX_FLITS != 64 ||
        CRC_W != 64 || CRC_POLY != 64'h42F0_E1EB_A9EA_3693)
      $fatal(1, "acf_link: the netlist is the default size, these parameters are another");
  end

  // The netlist's own top is renamed when it is copied to the build folder
  acf_link_netlist netlist (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(tx_in_valid),
      .tx_in_ready(tx_in_ready),
      .tx_in_data(tx_in_data),
      .line_tx_valid(line_tx_valid),
      .line_tx_ready(line_tx_ready),
      .line_tx_sof(line_tx_sof),
      .line_tx_data(line_tx_data),
      .line_rx_valid(line_rx_valid),
      .line_rx_sof(line_rx_sof),
      .line_rx_data(line_rx_data),
      .line_rx_poison(line_rx_poison),
      .rx_out_valid(rx_out_valid),
      .rx_out_sof(rx_out_sof),
      .rx_out_data(rx_out_data),
      .link_up(link_up),
      .retrain_req(retrain_req),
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
