module acf_solver #(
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
    clk,
    rst_n,
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_eras,
    syn_rec_syn,
    chn_lb_rd_en,
    chn_lb_rd_slot,
    slv_lb_rd_data,
    slv_lb_rd_written
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Word records
  input wire syn_rec_valid;
  input wire [WD_W-1:0] syn_rec_desc;
  input wire [NSYN*SYM_W-1:0] syn_rec_eras;
  input wire [NSYN*SYM_W-1:0] syn_rec_syn;

  // Locator buffer read
  input wire chn_lb_rd_en;
  input wire [SLOT_W-1:0] chn_lb_rd_slot;
  output wire [LB_W-1:0] slv_lb_rd_data;
  output wire slv_lb_rd_written;

endmodule
