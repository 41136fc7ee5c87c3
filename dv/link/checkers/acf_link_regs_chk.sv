// APB and counter assertions bound into every acf_link_regs instance
module acf_link_regs_chk #(
    parameter integer LINE_W = 320,
    parameter integer FLIT_BEATS = 8,
    parameter integer SEQ_W = 10,
    parameter integer TX_FLITS = 128,
    parameter integer RX_FLITS = 64,
    parameter integer CRC_W = 64,
    parameter [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    cfg_sel_en,
    cfg_replay_timeout,
    cfg_replay_limit,
    cfg_req_timeout,
    cfg_init_holdoff,
    reg_retrain_clear,
    apb_setup_seen,
    reg_clear_q,
    reg_event_q,
    reg_counts
);

  `include "acf_link_defs.vh"

  localparam int COUNTERS = EVENTS;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic cfg_sel_en;
  input logic [TIMER_W-1:0] cfg_replay_timeout;
  input logic [LIMIT_W-1:0] cfg_replay_limit;
  input logic [TIMER_W-1:0] cfg_req_timeout;
  input logic [TIMER_W-1:0] cfg_init_holdoff;
  input logic reg_retrain_clear;
  input logic apb_setup_seen;
  input logic reg_clear_q;
  input logic [COUNTERS-1:0] reg_event_q;
  input logic [COUNTERS*CNT_W-1:0] reg_counts;

  logic first;
  logic write_done;

  assign first = psel && penable && apb_setup_seen && !pready;
  assign write_done = psel && penable && pready && pwrite;

  // Master side
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(penable) |-> psel && $past(psel && !penable));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    first |=> psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) &&
      $stable(pstrb));

  // Slave side
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable ##1 psel && penable |-> !pready ##1 pready);

  a_ready_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready |-> psel && penable && $past(first));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && !pwrite |-> prdata == 0);

  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(first) |-> $stable(prdata));

  // Controls change only on a write to them
  a_sel_en_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(cfg_sel_en) |-> $past(write_done && paddr[11:2] == 10'h002 && pstrb[0]));

  a_replay_timeout_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(cfg_replay_timeout) |-> $past(write_done && paddr[11:2] == 10'h004));

  a_replay_limit_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(cfg_replay_limit) |-> $past(write_done && paddr[11:2] == 10'h005));

  a_req_timeout_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(cfg_req_timeout) |-> $past(write_done && paddr[11:2] == 10'h006));

  a_init_holdoff_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(cfg_init_holdoff) |-> $past(write_done && paddr[11:2] == 10'h007));

  a_retrain_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_retrain_clear |->
      $past(write_done && paddr[11:2] == 10'h003 && pstrb[0] && pwdata[0]));

  // Counters count up by one per event until a clear
  logic clear_past;
  logic [COUNTERS-1:0] event_past;

  always_ff @(posedge clk) begin
    clear_past <= reg_clear_q;
    event_past <= reg_event_q;
  end

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index++) begin : g_counter
      logic [CNT_W-1:0] count;
      logic [CNT_W-1:0] count_past;
      assign count = reg_counts[index*CNT_W+:CNT_W];

      always_ff @(posedge clk) count_past <= count;

      a_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n)
        count != count_past |->
          (clear_past && count == 0) ||
          (!clear_past && event_past[index] && count == count_past + 1'b1));

      a_counts_event :
      assert property (@(posedge clk) disable iff (!rst_n)
        event_past[index] && !clear_past |-> count == count_past + 1'b1);
    end
  endgenerate

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) pready ##1 psel && !penable);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  c_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) reg_clear_q && reg_event_q != 0);

endmodule

bind acf_link_regs acf_link_regs_chk #(
    .LINE_W(LINE_W),
    .FLIT_BEATS(FLIT_BEATS),
    .SEQ_W(SEQ_W),
    .TX_FLITS(TX_FLITS),
    .RX_FLITS(RX_FLITS),
    .CRC_W(CRC_W),
    .CRC_POLY(CRC_POLY)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .cfg_sel_en(cfg_sel_en),
    .cfg_replay_timeout(cfg_replay_timeout),
    .cfg_replay_limit(cfg_replay_limit),
    .cfg_req_timeout(cfg_req_timeout),
    .cfg_init_holdoff(cfg_init_holdoff),
    .reg_retrain_clear(reg_retrain_clear),
    .apb_setup_seen(apb_setup_seen),
    .reg_clear_q(reg_clear_q),
    .reg_event_q(reg_event_q),
    .reg_counts(reg_counts)
);
