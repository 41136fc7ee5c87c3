// Forney unit with its push count held to what the Chien unit can send
module acf_forney_contract #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0
) (
    clk,
    rst_n,
    chn_fq_push,
    chn_fq_row,
    chn_fq_t,
    chn_fq_count,
    chn_fq_entries,
    fny_err_wr,
    fny_err_row,
    fny_err_data
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire chn_fq_push;
  input wire [ROW_W-1:0] chn_fq_row;
  input wire [T_W-1:0] chn_fq_t;
  input wire [LCNT_W-1:0] chn_fq_count;
  input wire [LANES*FE_W-1:0] chn_fq_entries;
  output wire fny_err_wr;
  output wire [ROW_W-1:0] fny_err_row;
  output wire [DATA_W-1:0] fny_err_data;

  // A row has at most one root per lane. Counts above LANES are clamped
  // rather than assumed away, so the proof covers every legal input.
  localparam [LCNT_W-1:0] COUNT_MAX = LANES[LCNT_W-1:0];
  wire [LCNT_W-1:0] count_legal = (chn_fq_count > COUNT_MAX) ? COUNT_MAX : chn_fq_count;

  acf_forney #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR)
  ) u_forney (
      .clk(clk),
      .rst_n(rst_n),
      .chn_fq_push(chn_fq_push),
      .chn_fq_row(chn_fq_row),
      .chn_fq_t(chn_fq_t),
      .chn_fq_count(count_legal),
      .chn_fq_entries(chn_fq_entries),
      .fny_err_wr(fny_err_wr),
      .fny_err_row(fny_err_row),
      .fny_err_data(fny_err_data)
  );

endmodule
