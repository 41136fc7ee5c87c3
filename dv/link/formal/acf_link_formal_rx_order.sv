// Proof harness: the receive order unit alone, under the receive check's
// guarantees
module acf_link_formal_rx_order #(
    parameter integer LINE_W = 32,
    parameter integer FLIT_BEATS = 2,
    parameter integer SEQ_W = 4,
    parameter integer TX_FLITS = 4,
    parameter integer RX_FLITS = 4,
    parameter integer CRC_W = 8,
    parameter [63:0] CRC_POLY = 64'h07
) (
    clk,
    rxc_gate_valid,
    rxc_gate_seq,
    rxc_wr_valid,
    rxc_wr_row,
    rxc_wr_data,
    rxc_res_valid,
    rxc_res,
    sch_req_taken,
    cfg_sel_en,
    cfg_req_timeout,
    cfg_init_holdoff
);

  `include "acf_link_defs.vh"

  localparam integer IN_FLIGHT = 3;

  input logic clk;
  input logic rxc_gate_valid;
  input logic [SEQ_W-1:0] rxc_gate_seq;
  input logic rxc_wr_valid;
  input logic [RX_ROW_W-1:0] rxc_wr_row;
  input logic [OUT_W-1:0] rxc_wr_data;
  input logic rxc_res_valid;
  input logic [RES_W-1:0] rxc_res;
  input logic sch_req_taken;
  input logic cfg_sel_en;
  input logic [TIMER_W-1:0] cfg_req_timeout;
  input logic [TIMER_W-1:0] cfg_init_holdoff;

  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic rxo_gate_ok;
  logic rx_out_valid;
  logic rx_out_sof;
  logic [OUT_W-1:0] rx_out_data;
  logic [SEQ_W-1:0] rxo_ack;
  logic rxo_req_valid;
  logic rxo_req_kind;
  logic [SEQ_W-1:0] rxo_req_seq;
  logic rxo_link_up;
  logic rxo_init_seen;
  logic rxo_peer_ack_valid;
  logic [SEQ_W-1:0] rxo_peer_ack;
  logic rxo_peer_req_valid;
  logic rxo_peer_req_kind;
  logic [SEQ_W-1:0] rxo_peer_req_seq;
  logic rxo_ev_delivered;
  logic rxo_ev_bad;
  logic rxo_ev_dup;
  logic rxo_ev_ignored;
  logic rxo_ev_past;
  logic rxo_ev_peer_restart;
  logic rxo_ev_no_init;

  acf_link_rx_order #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_rx_order (
      .clk(clk),
      .rst_n(rst_n),
      .rxc_gate_valid(rxc_gate_valid),
      .rxc_gate_seq(rxc_gate_seq),
      .rxo_gate_ok(rxo_gate_ok),
      .rxc_wr_valid(rxc_wr_valid),
      .rxc_wr_row(rxc_wr_row),
      .rxc_wr_data(rxc_wr_data),
      .rxc_res_valid(rxc_res_valid),
      .rxc_res(rxc_res),
      .rx_out_valid(rx_out_valid),
      .rx_out_sof(rx_out_sof),
      .rx_out_data(rx_out_data),
      .rxo_ack(rxo_ack),
      .rxo_req_valid(rxo_req_valid),
      .rxo_req_kind(rxo_req_kind),
      .rxo_req_seq(rxo_req_seq),
      .sch_req_taken(sch_req_taken),
      .rxo_link_up(rxo_link_up),
      .rxo_init_seen(rxo_init_seen),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .rxo_peer_req_valid(rxo_peer_req_valid),
      .rxo_peer_req_kind(rxo_peer_req_kind),
      .rxo_peer_req_seq(rxo_peer_req_seq),
      .cfg_sel_en(cfg_sel_en),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_init_holdoff(cfg_init_holdoff),
      .rxo_ev_delivered(rxo_ev_delivered),
      .rxo_ev_bad(rxo_ev_bad),
      .rxo_ev_dup(rxo_ev_dup),
      .rxo_ev_ignored(rxo_ev_ignored),
      .rxo_ev_past(rxo_ev_past),
      .rxo_ev_peer_restart(rxo_ev_peer_restart),
      .rxo_ev_no_init(rxo_ev_no_init)
  );

  // Written flits between gate and result, oldest first
  logic [SEQ_W-1:0] flight_seq[0:IN_FLIGHT-1];
  logic [1:0] flight_count;
  logic newest_ok;
  logic push;
  logic pop;

  assign push = rxo_gate_ok;
  assign pop = rxc_res_valid && rxc_res[RES_WRITTEN];

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_count <= '0;
      newest_ok <= 1'b0;
    end else begin
      flight_count <= flight_count + push - pop;
      if (rxc_gate_valid) newest_ok <= rxo_gate_ok;
      if (pop) begin
        for (int i = 0; i < IN_FLIGHT - 1; i++) flight_seq[i] <= flight_seq[i+1];
      end
      if (push) flight_seq[pop ? flight_count - 1'b1 : flight_count] <= rxc_gate_seq;
    end
  end

  // Receive check guarantees, each also asserted in simulation by the
  // receive order checker: at most three written flits wait for their
  // result (a_claims_bounded), results come in flit order (a_result_has_claim),
  // a good written flit's result carries the header its gate saw
  // (a_result_header), and rows are written only for the newest flit, when
  // its gate passed and before its result (a_write_claimed_slot)
  logic [SEQ_W-1:0] head_seq;
  logic [SEQ_W-1:0] tail_seq;
  logic [RX_W-1:0] wr_slot;

  assign head_seq = flight_seq[0];
  assign tail_seq = flight_seq[flight_count-1'b1];
  assign wr_slot = RX_W'((ROWS_PER_FLIT > 1) ? (rxc_wr_row >> ROWSEL_W) : rxc_wr_row);

  always @* begin
    if (rst_n) begin
      assume (!(rxo_gate_ok && flight_count == IN_FLIGHT && !pop));
      assume (!pop || flight_count != 0);
      if (pop && rxc_res[RES_GOOD]) begin
        assume (rxc_res[RES_TYPE+:HDR_TYPE_W] == TYPE_PAYLOAD);
        assume (rxc_res[RES_SEQ+:SEQ_W] == head_seq);
      end
      assume (!rxc_wr_valid || (newest_ok && flight_count != 0 && wr_slot == tail_seq[RX_W-1:0]));
    end
  end

  // Window two cycles back, which the ack and requests show
  logic past_valid = 1'b0;
  logic past2_valid = 1'b0;
  logic [SEQ_W-1:0] d_past1;
  logic [SEQ_W-1:0] h_past1;
  logic [RX_FLITS-1:0] valid_past1;
  logic [SEQ_W-1:0] d_past2;
  logic [SEQ_W-1:0] h_past2;
  logic [RX_FLITS-1:0] valid_past2;
  logic [SEQ_W-1:0] d;
  logic [SEQ_W-1:0] h;
  logic [RX_FLITS-1:0] valid;
  logic [RX_FLITS-1:0] claimed;

  assign d = u_rx_order.rxo_d_q;
  assign h = u_rx_order.rxo_h_q;
  assign valid = u_rx_order.rxo_valid_q;
  assign claimed = u_rx_order.rxo_claimed_q;

  always @(posedge clk) begin
    past_valid <= rst_n;
    past2_valid <= past_valid;
    d_past1 <= d;
    h_past1 <= h;
    valid_past1 <= valid;
    d_past2 <= d_past1;
    h_past2 <= h_past1;
    valid_past2 <= valid_past1;
  end

  function automatic logic [SEQ_W-1:0] first_missing(input logic [SEQ_W-1:0] d,
                                                     input logic [SEQ_W-1:0] h,
                                                     input logic [RX_FLITS-1:0] valid);
    logic [SEQ_W-1:0] seq;
    first_missing = h;
    for (int j = RX_FLITS - 1; j >= 0; j--) begin
      seq = d + SEQ_W'(j);
      if (SEQ_W'(j) < SEQ_W'(h - d) && !valid[seq[RX_W-1:0]]) first_missing = seq;
    end
  endfunction

  function automatic logic hole_or_h(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] d,
                                     input logic [SEQ_W-1:0] h,
                                     input logic [RX_FLITS-1:0] valid);
    logic [SEQ_W-1:0] offset;
    offset = seq - d;
    return (offset == SEQ_W'(h - d)) || ((offset < SEQ_W'(h - d)) && !valid[seq[RX_W-1:0]]);
  endfunction

  logic [RX_W-1:0] gate_slot;

  assign gate_slot = rxc_gate_seq[RX_W-1:0];

  always @(posedge clk) begin
    if (rst_n) begin
      // No claim or write lands on a valid or claimed slot
      assert (!rxo_gate_ok || (!valid[gate_slot] && !claimed[gate_slot]));
      assert (!rxc_wr_valid || (claimed[wr_slot] && !valid[wr_slot]));

      // The window never spans more than RX_FLITS
      assert (SEQ_W'(h - d) <= RX_FLITS);

      // Requests only for a hole or H, go-back-N from the first missing
      if (past2_valid && rxo_req_valid) begin
        if (rxo_req_kind == REQ_SELECTIVE) assert (hole_or_h(rxo_req_seq, d_past2, h_past2, valid_past2));
        else assert (rxo_req_seq == first_missing(d_past2, h_past2, valid_past2));
      end
    end
  end

  // Reachability of the cases above, so the assumptions leave them open
  always @(posedge clk) begin
    if (rst_n) begin
      cover (rxo_gate_ok && flight_count == 2);
      cover (rxc_wr_valid && pop);
      cover (SEQ_W'(h - d) == RX_FLITS && rx_out_valid);
      cover (past2_valid && rxo_req_valid && rxo_req_kind == REQ_SELECTIVE &&
             rxo_req_seq != h_past2);
      cover (past2_valid && rxo_req_valid && rxo_req_kind == REQ_GO_BACK);
    end
  end

endmodule
