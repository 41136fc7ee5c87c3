// Window, gate, request and delivery assertions bound into every acf_link_rx_order instance
module acf_link_rx_order_chk #(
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
    rxc_gate_valid,
    rxc_gate_seq,
    rxo_gate_ok,
    rxc_wr_valid,
    rxc_wr_row,
    rxc_res_valid,
    rxc_res,
    rx_out_valid,
    rx_out_sof,
    rxo_ack,
    rxo_req_valid,
    rxo_req_kind,
    rxo_req_seq,
    sch_req_taken,
    rxo_link_up,
    rxo_init_seen,
    rxo_peer_ack_valid,
    rxo_peer_req_valid,
    rxo_ev_delivered,
    rxo_ev_bad,
    rxo_ev_dup,
    rxo_ev_ignored,
    rxo_ev_past,
    rxo_d_q,
    rxo_h_q,
    rxo_valid_q,
    rxo_claimed_q,
    rxo_requested_q,
    rxo_deliver_start,
    rxo_claim_count_q
);

  `include "acf_link_defs.vh"

  // Three flits at most lie between gate and result, when every beat is a
  // SOF that cuts the flit before it
  localparam integer CLAIMS_IN_FLIGHT = 3;

  input logic clk;
  input logic rst_n;
  input logic rxc_gate_valid;
  input logic [SEQ_W-1:0] rxc_gate_seq;
  input logic rxo_gate_ok;
  input logic rxc_wr_valid;
  input logic [RX_ROW_W-1:0] rxc_wr_row;
  input logic rxc_res_valid;
  input logic [RES_W-1:0] rxc_res;
  input logic rx_out_valid;
  input logic rx_out_sof;
  input logic [SEQ_W-1:0] rxo_ack;
  input logic rxo_req_valid;
  input logic rxo_req_kind;
  input logic [SEQ_W-1:0] rxo_req_seq;
  input logic sch_req_taken;
  input logic rxo_link_up;
  input logic rxo_init_seen;
  input logic rxo_peer_ack_valid;
  input logic rxo_peer_req_valid;
  input logic rxo_ev_delivered;
  input logic rxo_ev_bad;
  input logic rxo_ev_dup;
  input logic rxo_ev_ignored;
  input logic rxo_ev_past;
  input logic [SEQ_W-1:0] rxo_d_q;
  input logic [SEQ_W-1:0] rxo_h_q;
  input logic [RX_FLITS-1:0] rxo_valid_q;
  input logic [RX_FLITS-1:0] rxo_claimed_q;
  input logic [RX_FLITS-1:0] rxo_requested_q;
  input logic rxo_deliver_start;
  input logic [2:0] rxo_claim_count_q;

  logic [SEQ_W-1:0] span;
  logic [RX_W-1:0] gate_slot;
  logic [RX_W-1:0] d_slot;
  logic [RX_W-1:0] wr_slot;
  logic [RX_W-1:0] writer_slot_q;
  logic writer_ok_q;
  logic [RX_FLITS-1:0] in_window;
  logic [SEQ_W-1:0] first_missing;
  logic [SEQ_W-1:0] d_past1;
  logic [SEQ_W-1:0] h_past1;
  logic [RX_FLITS-1:0] valid_past1;
  logic [SEQ_W-1:0] first_missing_past1;
  logic [SEQ_W-1:0] d_past2;
  logic [SEQ_W-1:0] h_past2;
  logic [RX_FLITS-1:0] valid_past2;
  logic [SEQ_W-1:0] first_missing_past2;
  logic [1:0] up_cycles;

  assign span = rxo_h_q - rxo_d_q;
  assign gate_slot = rxc_gate_seq[RX_W-1:0];
  assign d_slot = rxo_d_q[RX_W-1:0];
  assign wr_slot = RX_W'((ROWS_PER_FLIT > 1) ? (rxc_wr_row >> ROWSEL_W) : rxc_wr_row);

  // Slots between D and H, and the first one that is missing there
  always_comb begin
    for (int i = 0; i < RX_FLITS; i++) begin
      logic [SEQ_W-1:0] offset;
      offset = SEQ_W'(i) - rxo_d_q;
      in_window[i] = (offset % RX_FLITS) < span;
    end
    first_missing = rxo_h_q;
    for (int j = RX_FLITS - 1; j >= 0; j--) begin
      logic [SEQ_W-1:0] seq;
      seq = rxo_d_q + SEQ_W'(j);
      if (SEQ_W'(j) < span && !rxo_valid_q[seq[RX_W-1:0]]) first_missing = seq;
    end
  end

  // The flit that writes rows is the last one gated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_slot_q <= '0;
      writer_ok_q <= 1'b0;
    end else if (rxc_gate_valid) begin
      writer_slot_q <= gate_slot;
      writer_ok_q <= rxo_gate_ok;
    end
  end

  // Sequence number of every flit written since its gate, until its result
  logic [SEQ_W-1:0] gated_seq_q[CLAIMS_IN_FLIGHT+1];
  logic [1:0] gated_wr_q;
  logic [1:0] gated_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated_wr_q <= '0;
      gated_rd_q <= '0;
    end else begin
      if (rxo_gate_ok) gated_wr_q <= gated_wr_q + 1'b1;
      if (rxc_res_valid && rxc_res[RES_WRITTEN]) gated_rd_q <= gated_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rxo_gate_ok) gated_seq_q[gated_wr_q] <= rxc_gate_seq;
  end

  // The ack and the request read the window as it was two cycles before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_cycles <= '0;
      d_past1 <= '0;
      h_past1 <= '0;
      valid_past1 <= '0;
      first_missing_past1 <= '0;
      d_past2 <= '0;
      h_past2 <= '0;
      valid_past2 <= '0;
      first_missing_past2 <= '0;
    end else begin
      if (up_cycles != 2'd2) up_cycles <= up_cycles + 1'b1;
      d_past1 <= rxo_d_q;
      h_past1 <= rxo_h_q;
      valid_past1 <= rxo_valid_q;
      first_missing_past1 <= first_missing;
      d_past2 <= d_past1;
      h_past2 <= h_past1;
      valid_past2 <= valid_past1;
      first_missing_past2 <= first_missing_past1;
    end
  end

  function automatic logic hole_or_h(logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] d,
                                     logic [SEQ_W-1:0] h, logic [RX_FLITS-1:0] valid);
    logic [SEQ_W-1:0] offset;
    offset = seq - d;
    return (offset == h - d) || ((offset < h - d) && !valid[seq[RX_W-1:0]]);
  endfunction

  // Window
  a_h_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) span <= RX_FLITS);

  a_valid_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (rxo_valid_q & ~in_window) == '0);

  a_valid_or_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) (rxo_valid_q & rxo_claimed_q) == '0);

  a_requested_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    span < RX_FLITS |-> (rxo_requested_q & ~in_window & ~(RX_FLITS'(1) << rxo_h_q[RX_W-1:0])) == '0);

  a_d_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_d_q != $past(rxo_d_q) |-> rxo_d_q == $past(rxo_d_q) + 1'b1);

  // Write gate and claims
  a_gate_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_gate_ok |-> rxc_gate_valid);

  a_gate_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_gate_ok |-> rxo_init_seen && !rxo_valid_q[gate_slot] && !rxo_claimed_q[gate_slot] &&
      (SEQ_W'(rxc_gate_seq - rxo_d_q) < RX_FLITS));

  a_gate_claims :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_gate_ok |=> rxo_claimed_q[$past(gate_slot)]);

  a_write_claimed_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_wr_valid |-> writer_ok_q && wr_slot == writer_slot_q && rxo_claimed_q[wr_slot]);

  a_write_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_wr_valid |-> !rxo_valid_q[wr_slot]);

  a_claims_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_claim_count_q <= CLAIMS_IN_FLIGHT);

  a_result_has_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_res_valid && rxc_res[RES_WRITTEN] |-> rxo_claim_count_q != 0);

  a_result_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_res_valid && rxc_res[RES_WRITTEN] && rxc_res[RES_GOOD] |->
      rxc_res[RES_TYPE+:HDR_TYPE_W] == TYPE_PAYLOAD &&
      rxc_res[RES_SEQ+:SEQ_W] == gated_seq_q[gated_rd_q]);

  // Only a good written flit makes its own claimed slot valid
  for (genvar i = 0; i < RX_FLITS; i++) begin : g_slot
    a_valid_from_claim :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(rxo_valid_q[i]) |-> $past(rxo_claimed_q[i] && rxc_res_valid && rxc_res[RES_GOOD] &&
        rxc_res[RES_WRITTEN]));

    a_valid_left_by_delivery :
    assert property (@(posedge clk) disable iff (!rst_n)
      $fell(rxo_valid_q[i]) |-> $past(rxo_deliver_start && d_slot == i));

    a_claim_only_at_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(rxo_claimed_q[i]) |-> $past(rxo_gate_ok && gate_slot == i));
  end

  // Delivery
  a_deliver_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_deliver_start |-> rxo_valid_q[d_slot] ##1 rxo_d_q == $past(rxo_d_q) + 1'b1);

  if (ROWS_PER_FLIT > 1) begin : g_rows
    a_transfers_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_out_valid && rx_out_sof |=> (rx_out_valid && !rx_out_sof) [* (ROWS_PER_FLIT - 1)]);
  end

  a_transfer_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_out_valid && !rx_out_sof |-> $past(rx_out_valid));

  a_delivered_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_ev_delivered == (rx_out_valid && rx_out_sof));

  // Acknowledgement and requests
  a_ack_first_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_cycles == 2'd2 |-> rxo_ack == first_missing_past2 - 1'b1);

  a_request_selective :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_cycles == 2'd2 && rxo_req_valid && rxo_req_kind == REQ_SELECTIVE |->
      hole_or_h(rxo_req_seq, d_past2, h_past2, valid_past2));

  a_request_go_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_cycles == 2'd2 && rxo_req_valid && rxo_req_kind == REQ_GO_BACK |->
      rxo_req_seq == first_missing_past2);

  a_taken_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) sch_req_taken |-> rxo_req_valid);

  a_taken_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sch_req_taken |=> !sch_req_taken);

  // Link start and pulses
  a_up_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_link_up |-> rxo_init_seen);

  a_up_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rxo_link_up) |-> rxo_link_up);

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rxo_init_seen) |-> rxo_init_seen);

  a_peer_request_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_peer_req_valid |-> rxo_peer_ack_valid);

  a_one_decision_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({rxo_ev_bad, rxo_ev_dup, rxo_ev_ignored, rxo_ev_past}));

  a_no_write_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !rxo_init_seen |-> rxo_claimed_q == '0);

  // Cases the tests should reach
  c_gate_claimed :
  cover property (@(posedge clk) disable iff (!rst_n)
    rxc_gate_valid && rxo_claimed_q[gate_slot] && SEQ_W'(rxc_gate_seq - rxo_d_q) < RX_FLITS);

  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) span == RX_FLITS);

  c_result_with_gate :
  cover property (@(posedge clk) disable iff (!rst_n) rxc_res_valid && rxo_gate_ok);

  c_go_back_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_req_taken && rxo_req_kind == REQ_GO_BACK);

endmodule

bind acf_link_rx_order acf_link_rx_order_chk #(
    .LINE_W(LINE_W),
    .FLIT_BEATS(FLIT_BEATS),
    .SEQ_W(SEQ_W),
    .TX_FLITS(TX_FLITS),
    .RX_FLITS(RX_FLITS),
    .CRC_W(CRC_W),
    .CRC_POLY(CRC_POLY)
) u_rx_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rxc_gate_valid(rxc_gate_valid),
    .rxc_gate_seq(rxc_gate_seq),
    .rxo_gate_ok(rxo_gate_ok),
    .rxc_wr_valid(rxc_wr_valid),
    .rxc_wr_row(rxc_wr_row),
    .rxc_res_valid(rxc_res_valid),
    .rxc_res(rxc_res),
    .rx_out_valid(rx_out_valid),
    .rx_out_sof(rx_out_sof),
    .rxo_ack(rxo_ack),
    .rxo_req_valid(rxo_req_valid),
    .rxo_req_kind(rxo_req_kind),
    .rxo_req_seq(rxo_req_seq),
    .sch_req_taken(sch_req_taken),
    .rxo_link_up(rxo_link_up),
    .rxo_init_seen(rxo_init_seen),
    .rxo_peer_ack_valid(rxo_peer_ack_valid),
    .rxo_peer_req_valid(rxo_peer_req_valid),
    .rxo_ev_delivered(rxo_ev_delivered),
    .rxo_ev_bad(rxo_ev_bad),
    .rxo_ev_dup(rxo_ev_dup),
    .rxo_ev_ignored(rxo_ev_ignored),
    .rxo_ev_past(rxo_ev_past),
    .rxo_d_q(rxo_d_q),
    .rxo_h_q(rxo_h_q),
    .rxo_valid_q(rxo_valid_q),
    .rxo_claimed_q(rxo_claimed_q),
    .rxo_requested_q(rxo_requested_q),
    .rxo_deliver_start(rxo_deliver_start),
    .rxo_claim_count_q(rxo_claim_count_q)
);
