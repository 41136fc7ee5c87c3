// Port bundles of acf_top as seen by the testbench

`include "acf_tb_defs.svh"

interface acf_rx_in_if (
    input logic clk
);
  logic                   rst_n;
  logic                   valid;
  logic                   soc;
  logic [`ACF_DATA_W-1:0] data;
  logic [ `ACF_LANES-1:0] erase;
endinterface

interface acf_rx_out_if (
    input logic clk
);
  logic                       valid;
  logic                       soc;
  logic [    `ACF_DATA_W-1:0] data;
  logic                       poison;
  logic                       sts_valid;
  logic                       sts_uncorr;
  logic                       sts_detect;
  logic                       sts_cut;
  logic [ `ACF_STS_SYM_W-1:0] sts_symbols;
  logic [`ACF_STS_BITS_W-1:0] sts_bits;
  logic [ `ACF_STS_ERA_W-1:0] sts_erasures;
endinterface

interface acf_tx_if (
    input logic clk
);
  logic                   in_valid;
  logic                   in_soc;
  logic [`ACF_DATA_W-1:0] in_data;
  logic                   out_valid;
  logic                   out_soc;
  logic [`ACF_DATA_W-1:0] out_data;
  logic                   out_cut;
endinterface

interface acf_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
