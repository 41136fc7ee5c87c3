// APB and code-register assertions bound into every acf_regs instance
module acf_regs_chk #(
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
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    apb_setup_seen,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    ing_code_take,
    rx_write,
    rx_legal,
    tx_write,
    tx_legal,
    cfg_err_q
);

  `include "acf_defs.vh"
  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic apb_setup_seen;
  input logic reg_rx_pend_valid;
  input logic [CODE_W-1:0] reg_rx_pend_code;
  input logic ing_code_take;
  input logic rx_write;
  input logic rx_legal;
  input logic tx_write;
  input logic tx_legal;
  input logic cfg_err_q;

  // Master side
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(penable) |-> psel && $past(psel && !penable));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready && apb_setup_seen |=> psel && penable && $stable(paddr) &&
      $stable(pwrite) &&
      $stable(pwdata));

  // Slave side
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable ##1 psel && penable |-> !pready ##1 pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready |-> psel && penable);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    pslverr |-> pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    pslverr && !pwrite |-> prdata == 0);

  // Code registers
  a_take_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_code_take && !(rx_write && rx_legal) |=> !reg_rx_pend_valid);

  a_legal_write_pends :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_write && rx_legal |=> reg_rx_pend_valid);

  a_pending_code_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rx_write && rx_legal) |=> $stable(reg_rx_pend_code));

  a_cfg_err_on_illegal :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(cfg_err_q) |-> $past((rx_write && !rx_legal) || (tx_write && !tx_legal)));

  c_take_with_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    ing_code_take && rx_write && rx_legal);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule

bind acf_regs acf_regs_chk #(
    .SYM_W(SYM_W),
    .LANES(LANES),
    .T_MAX(T_MAX),
    .N_MAX(N_MAX),
    .FIELD_POLY(FIELD_POLY),
    .FCR(FCR),
    .ERASURE_EN(ERASURE_EN),
    .ENCODER_EN(ENCODER_EN),
    .DETECT_EN(DETECT_EN),
    .HISTOGRAM_EN(HISTOGRAM_EN)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .apb_setup_seen(apb_setup_seen),
    .reg_rx_pend_valid(reg_rx_pend_valid),
    .reg_rx_pend_code(reg_rx_pend_code),
    .ing_code_take(ing_code_take),
    .rx_write(rx_write),
    .rx_legal(rx_legal),
    .tx_write(tx_write),
    .tx_legal(tx_legal),
    .cfg_err_q(cfg_err_q)
);
