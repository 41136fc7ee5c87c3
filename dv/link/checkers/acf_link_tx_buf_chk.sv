// Assertions bound into every acf_link_tx_buf instance
module acf_link_tx_buf_chk #(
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
    tx_in_valid,
    tx_in_ready,
    rxo_peer_ack_valid,
    rxo_peer_ack,
    sch_send_seq,
    sch_hold_valid,
    sch_hold_seq,
    sch_rd_valid,
    sch_rd_seq,
    txb_wr_seq,
    txb_base_seq,
    txb_ack_moved,
    txb_ev_ack_err,
    txb_wr_beat_q
);

  `include "acf_link_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic tx_in_valid;
  input logic tx_in_ready;
  input logic rxo_peer_ack_valid;
  input logic [SEQ_W-1:0] rxo_peer_ack;
  input logic [SEQ_W-1:0] sch_send_seq;
  input logic sch_hold_valid;
  input logic [SEQ_W-1:0] sch_hold_seq;
  input logic sch_rd_valid;
  input logic [SEQ_W-1:0] sch_rd_seq;
  input logic [SEQ_W-1:0] txb_wr_seq;
  input logic [SEQ_W-1:0] txb_base_seq;
  input logic txb_ack_moved;
  input logic txb_ev_ack_err;
  input logic [BEAT_W-1:0] txb_wr_beat_q;

  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(FLIT_BEATS - 1);

  logic [SEQ_W-1:0] held;
  logic [SEQ_W-1:0] sent;
  logic [SEQ_W-1:0] ack_span;
  logic ack_in_window;
  logic take;
  logic hold_released;
  logic hold_start;
  logic [1:0] cycles_out_of_reset;
  logic hold_valid_q;
  logic [SEQ_W-1:0] hold_seq_q;

  assign held = txb_wr_seq - txb_base_seq;
  assign sent = sch_send_seq - txb_base_seq;
  assign ack_span = rxo_peer_ack - txb_base_seq + 1'b1;
  assign ack_in_window = ack_span <= sent;
  assign take = tx_in_valid && tx_in_ready;
  assign hold_released = (sch_hold_seq - txb_base_seq) >= held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= '0;
    else if (cycles_out_of_reset != 2'd3) cycles_out_of_reset <= cycles_out_of_reset + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid_q <= 1'b0;
    else hold_valid_q <= sch_hold_valid;
  end

  always_ff @(posedge clk) hold_seq_q <= sch_hold_seq;

  // Window
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= TX_FLITS);

  a_send_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) sent <= held);

  a_base_not_past_send :
  assert property (@(posedge clk) disable iff (!rst_n)
    txb_ack_moved |-> (txb_base_seq - $past(txb_base_seq)) <= ($past(sch_send_seq) - $past(txb_base_seq)));

  a_release_on_window_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    txb_base_seq != $past(txb_base_seq) |->
      $past(rxo_peer_ack_valid && ack_in_window) && txb_base_seq == $past(rxo_peer_ack) + 1'b1);

  a_window_ack_releases :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_peer_ack_valid && ack_in_window |=> txb_base_seq == $past(rxo_peer_ack) + 1'b1);

  a_moved_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    txb_ack_moved == (txb_base_seq != $past(txb_base_seq)));

  a_ack_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    txb_ev_ack_err == (rxo_peer_ack_valid && !ack_in_window));

  // Numbering
  a_wr_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    txb_wr_seq != $past(txb_wr_seq) |->
      $past(take && txb_wr_beat_q == BEAT_LAST) && txb_wr_seq == $past(txb_wr_seq) + 1'b1);

  a_last_beat_numbers :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && txb_wr_beat_q == BEAT_LAST |=> txb_wr_seq == $past(txb_wr_seq) + 1'b1);

  // Writes never land in a held flit's slot or in the slot being read
  a_no_write_into_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> held < TX_FLITS);

  a_no_write_into_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && sch_hold_valid |-> sch_hold_seq[TX_W-1:0] != txb_wr_seq[TX_W-1:0]);

  // Ready
  a_ready_low_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_out_of_reset == 2'd0 |-> !tx_in_ready);

  a_ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) held == TX_FLITS |-> !tx_in_ready);

  a_ready_low_on_released_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_hold_valid && hold_released && sch_hold_seq[TX_W-1:0] == txb_wr_seq[TX_W-1:0] |->
      !tx_in_ready);

  // Scheduler side. A hold starts on a complete flit that was not released
  // in the cycle before, and every read lies under the hold.
  assign hold_start = sch_hold_valid && !(hold_valid_q && hold_seq_q == sch_hold_seq);

  a_sched_hold_on_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_out_of_reset != 2'd0 && hold_start |->
      (sch_hold_seq - $past(txb_base_seq)) < (txb_wr_seq - $past(txb_base_seq)));

  a_sched_read_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rd_valid |-> sch_hold_valid && sch_rd_seq == sch_hold_seq);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == TX_FLITS && tx_in_valid);

  c_released_hold_blocks :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_hold_valid && hold_released && sch_hold_seq[TX_W-1:0] == txb_wr_seq[TX_W-1:0] && tx_in_valid);

  c_ack_err :
  cover property (@(posedge clk) disable iff (!rst_n) txb_ev_ack_err);

endmodule

bind acf_link_tx_buf acf_link_tx_buf_chk #(
    .LINE_W(LINE_W),
    .FLIT_BEATS(FLIT_BEATS),
    .SEQ_W(SEQ_W),
    .TX_FLITS(TX_FLITS),
    .RX_FLITS(RX_FLITS),
    .CRC_W(CRC_W),
    .CRC_POLY(CRC_POLY)
) u_tx_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_in_valid(tx_in_valid),
    .tx_in_ready(tx_in_ready),
    .rxo_peer_ack_valid(rxo_peer_ack_valid),
    .rxo_peer_ack(rxo_peer_ack),
    .sch_send_seq(sch_send_seq),
    .sch_hold_valid(sch_hold_valid),
    .sch_hold_seq(sch_hold_seq),
    .sch_rd_valid(sch_rd_valid),
    .sch_rd_seq(sch_rd_seq),
    .txb_wr_seq(txb_wr_seq),
    .txb_base_seq(txb_base_seq),
    .txb_ack_moved(txb_ack_moved),
    .txb_ev_ack_err(txb_ev_ack_err),
    .txb_wr_beat_q(txb_wr_beat_q)
);
