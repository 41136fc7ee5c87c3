// APB and handshake assertions bound into every acf_lane_regs instance
module acf_lane_regs_chk #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    rx_rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    reg_cfg_req,
    reg_cfg_data,
    reg_rd_req,
    reg_rd_tag,
    rxs_rd_tag,
    reg_cause_ack,
    rx_aligned,
    irq,
    apb_setup_q,
    apb_wait_q,
    phy_read,
    rd_start,
    rd_answer,
    rd_done,
    rd_fail,
    reg_rx_in_reset,
    reg_cfg_ack_sync,
    reg_rd_ack_sync,
    reg_rd_busy_q,
    reg_aligned_sync,
    reg_framing_up_sync,
    cause_event,
    reg_cause_q,
    reg_irq_en_q
);

  `include "acf_lane_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic reg_cfg_req;
  input logic [CFG_W-1:0] reg_cfg_data;
  input logic reg_rd_req;
  input logic [RD_TAG_W-1:0] reg_rd_tag;
  input logic [RD_TAG_W-1:0] rxs_rd_tag;
  input logic [PHY_CAUSES-1:0] reg_cause_ack;
  input logic rx_aligned;
  input logic irq;
  input logic apb_setup_q;
  input logic apb_wait_q;
  input logic phy_read;
  input logic rd_start;
  input logic rd_answer;
  input logic rd_done;
  input logic rd_fail;
  input logic reg_rx_in_reset;
  input logic reg_cfg_ack_sync;
  input logic reg_rd_ack_sync;
  input logic reg_rd_busy_q;
  input logic reg_aligned_sync;
  input logic reg_framing_up_sync;
  input logic [PHY_CAUSES-1:0] cause_event;
  input logic [CAUSES-1:0] reg_cause_q;
  input logic [CAUSES-1:0] reg_irq_en_q;

  logic first;
  logic answer;

  assign first  = psel && penable && apb_setup_q && !pready && !apb_wait_q;
  assign answer = reg_rd_busy_q && reg_rd_ack_sync == reg_rd_req && rxs_rd_tag == reg_rd_tag;

  // Master side
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      penable
  ) |-> psel && $past(
      psel && !penable
  ));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Slave side
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_first_cycle_waits :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> !pready);

  a_clk_side_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) first && !rd_start |=> pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  // Reads of the receive half
  a_read_time_out :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> ##[1:RD_TIMEOUT] pready);

  a_read_in_reset_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    first && phy_read && reg_rx_in_reset |=> pready && pslverr);

  a_read_blocked_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    first && phy_read && reg_rd_busy_q |=> pready && pslverr);

  a_read_only_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_wait_q && !pready ##1 pready && !pslverr |-> $past(
      answer
  ));

  a_answer_ends_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_wait_q && psel && penable && answer |=> pready && !pslverr);

  // Handshakes: a request toggles only when the previous one is answered,
  // and its data or tag changes only with it
  a_cfg_toggle_when_idle :
  assert property (@(posedge clk) disable iff (!rx_rst_n) $changed(
      reg_cfg_req
  ) |-> $past(
      reg_cfg_req == reg_cfg_ack_sync
  ));

  a_cfg_data_held :
  assert property (@(posedge clk) disable iff (!rx_rst_n) $changed(
      reg_cfg_data
  ) |-> $changed(
      reg_cfg_req
  ));

  a_rd_toggle_when_idle :
  assert property (@(posedge clk) disable iff (!rx_rst_n) $changed(
      reg_rd_req
  ) |-> $past(
      !reg_rd_busy_q
  ));

  a_rd_tag_held :
  assert property (@(posedge clk) disable iff (!rx_rst_n) $changed(
      reg_rd_tag
  ) |-> $changed(
      reg_rd_req
  ));

  a_rd_sequence :
  assert property (@(posedge clk) disable iff (!rx_rst_n) reg_rd_tag[0] == reg_rd_req);

  a_handshake_reset :
  assert property (@(posedge clk)
    !rx_rst_n |-> !reg_cfg_req && !reg_rd_req && !reg_rd_busy_q && reg_cause_ack == '0);

  // Causes and interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(reg_cause_q & reg_irq_en_q));

  genvar cause;
  generate
    for (cause = 0; cause < PHY_CAUSES; cause++) begin : g_cause
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_n || !rx_rst_n)
        cause_event[cause] |=> reg_cause_q[cause]);
    end
  endgenerate

  // Receive-half values that flops on rst_n alone sample. While rst_n is
  // high they must change only at a rising edge of clk, or a reset of the
  // receive half asserted or released off the clock reaches those flops on
  // a path that no timing check covers. Each watcher counts the changes it
  // sees at a time with no rising edge of clk, and the assertions report a
  // count that moved during the cycle.
  realtime clk_rise_at = 0.0;
  bit armed = 1'b0;
  longint unsigned judged = 0;
  int unsigned answer_moves = 0;
  int unsigned done_moves = 0;
  int unsigned fail_moves = 0;
  int unsigned cause_moves = 0;
  int unsigned in_reset_moves = 0;
  int unsigned aligned_moves = 0;
  int unsigned status_moves = 0;
  int unsigned blocked_moves = 0;

  // Values start unknown, so nothing is judged before the first reset
  always @(negedge rst_n) armed = 1'b1;

  always @(posedge clk) begin
    clk_rise_at = $realtime;
    if (rst_n === 1'b0) armed = 1'b1;
  end

  function automatic bit between_edges();
    if (!armed || rst_n !== 1'b1) return 1'b0;
    judged++;
    return $realtime != clk_rise_at;
  endfunction

  always @(rd_answer) if (between_edges()) answer_moves++;
  always @(rd_done) if (between_edges()) done_moves++;
  always @(rd_fail) if (between_edges()) fail_moves++;
  always @(cause_event) if (between_edges()) cause_moves++;
  always @(reg_rx_in_reset) if (between_edges()) in_reset_moves++;
  always @(rx_aligned) if (between_edges()) aligned_moves++;
  always @(reg_aligned_sync or reg_framing_up_sync) if (between_edges()) status_moves++;
  always @(reg_rd_busy_q) if (between_edges()) blocked_moves++;

  a_answer_on_clk_edge :
  assert property (@(posedge clk) $stable(answer_moves));

  a_done_on_clk_edge :
  assert property (@(posedge clk) $stable(done_moves));

  a_fail_on_clk_edge :
  assert property (@(posedge clk) $stable(fail_moves));

  a_cause_event_on_clk_edge :
  assert property (@(posedge clk) $stable(cause_moves));

  a_rx_in_reset_on_clk_edge :
  assert property (@(posedge clk) $stable(in_reset_moves));

  a_rx_aligned_on_clk_edge :
  assert property (@(posedge clk) $stable(aligned_moves));

  a_status_sync_on_clk_edge :
  assert property (@(posedge clk) $stable(status_moves));

  a_read_blocked_on_clk_edge :
  assert property (@(posedge clk) $stable(blocked_moves));

  final
    $display(
        "%m: %0d changes of receive-half values judged, %0d between clk edges",
        judged,
        answer_moves + done_moves + fail_moves + cause_moves + in_reset_moves + aligned_moves +
            status_moves + blocked_moves
    );

  c_time_out :
  cover property (@(posedge clk) disable iff (!rst_n) apb_wait_q ##1 pready && pslverr);

  c_late_answer :
  cover property (@(posedge clk) disable iff (!rst_n) !apb_wait_q && answer);

  c_cfg_waits :
  cover property (@(posedge clk) disable iff (!rx_rst_n) reg_cfg_req != reg_cfg_ack_sync [* 4]);

endmodule

bind acf_lane_regs acf_lane_regs_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_rst_n(rx_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .reg_cfg_req(reg_cfg_req),
    .reg_cfg_data(reg_cfg_data),
    .reg_rd_req(reg_rd_req),
    .reg_rd_tag(reg_rd_tag),
    .rxs_rd_tag(rxs_rd_tag),
    .reg_cause_ack(reg_cause_ack),
    .rx_aligned(rx_aligned),
    .irq(irq),
    .apb_setup_q(apb_setup_q),
    .apb_wait_q(apb_wait_q),
    .phy_read(phy_read),
    .rd_start(rd_start),
    .rd_answer(rd_answer),
    .rd_done(rd_done),
    .rd_fail(rd_fail),
    .reg_rx_in_reset(reg_rx_in_reset),
    .reg_cfg_ack_sync(reg_cfg_ack_sync),
    .reg_rd_ack_sync(reg_rd_ack_sync),
    .reg_rd_busy_q(reg_rd_busy_q),
    .reg_aligned_sync(reg_aligned_sync),
    .reg_framing_up_sync(reg_framing_up_sync),
    .cause_event(cause_event),
    .reg_cause_q(reg_cause_q),
    .reg_irq_en_q(reg_irq_en_q)
);
