module acf_chien #(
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
    ing_ts_now,
    syn_rec_valid,
    syn_rec_desc,
    chn_lb_rd_en,
    chn_lb_rd_slot,
    slv_lb_rd_data,
    slv_lb_rd_written,
    chn_fq_push,
    chn_fq_row,
    chn_fq_t,
    chn_fq_count,
    chn_fq_entries,
    chn_vrd_valid,
    chn_vrd_seq,
    chn_vrd_ok
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] ing_ts_now;

  // Word records
  input wire syn_rec_valid;
  input wire [WD_W-1:0] syn_rec_desc;

  // Locator buffer read
  output wire chn_lb_rd_en;
  output wire [SLOT_W-1:0] chn_lb_rd_slot;
  input wire [LB_W-1:0] slv_lb_rd_data;
  input wire slv_lb_rd_written;

  // Forney queue push
  output wire chn_fq_push;
  output wire [ROW_W-1:0] chn_fq_row;
  output wire [T_W-1:0] chn_fq_t;
  output wire [LCNT_W-1:0] chn_fq_count;
  output wire [LANES*FE_W-1:0] chn_fq_entries;

  // Word verdict
  output wire chn_vrd_valid;
  output wire [SEQ_W-1:0] chn_vrd_seq;
  output wire chn_vrd_ok;

endmodule
