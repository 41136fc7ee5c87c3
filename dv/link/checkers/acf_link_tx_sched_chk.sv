// Line, read, queue and timer assertions bound into every acf_link_tx_sched
module acf_link_tx_sched_chk #(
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
    line_tx_valid,
    line_tx_ready,
    line_tx_sof,
    line_tx_data,
    txb_wr_seq,
    txb_take_last,
    txb_base_seq,
    txb_ack_moved,
    sch_rd_valid,
    sch_rd_seq,
    sch_rd_beat,
    sch_send_seq,
    sch_hold_valid,
    sch_hold_seq,
    rxo_req_valid,
    sch_req_taken,
    rxo_link_up,
    rxo_peer_ack_valid,
    rxo_peer_ack,
    rxo_peer_req_valid,
    rxo_peer_req_kind,
    rxo_peer_req_seq,
    cfg_replay_timeout,
    cfg_replay_limit,
    reg_retrain_clear,
    sch_retrain,
    sch_ev_req_drop,
    sch_ev_expiry,
    sch_pick,
    sch_pick_type,
    sch_pick_seq,
    sch_queue_count_q,
    sch_queue_live,
    sch_queue_same,
    sch_occ_q,
    sch_fifo_count_q,
    sch_timer_q,
    sch_expire,
    sch_run_q
);

  `include "acf_link_defs.vh"

  localparam integer COUNT_W = acf_link_clog2(REQ_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic line_tx_valid;
  input logic line_tx_ready;
  input logic line_tx_sof;
  input logic [LINE_W-1:0] line_tx_data;
  input logic [SEQ_W-1:0] txb_wr_seq;
  input logic txb_take_last;
  input logic [SEQ_W-1:0] txb_base_seq;
  input logic txb_ack_moved;
  input logic sch_rd_valid;
  input logic [SEQ_W-1:0] sch_rd_seq;
  input logic [BEAT_W-1:0] sch_rd_beat;
  input logic [SEQ_W-1:0] sch_send_seq;
  input logic sch_hold_valid;
  input logic [SEQ_W-1:0] sch_hold_seq;
  input logic rxo_req_valid;
  input logic sch_req_taken;
  input logic rxo_link_up;
  input logic rxo_peer_ack_valid;
  input logic [SEQ_W-1:0] rxo_peer_ack;
  input logic rxo_peer_req_valid;
  input logic rxo_peer_req_kind;
  input logic [SEQ_W-1:0] rxo_peer_req_seq;
  input logic [TIMER_W-1:0] cfg_replay_timeout;
  input logic [LIMIT_W-1:0] cfg_replay_limit;
  input logic reg_retrain_clear;
  input logic sch_retrain;
  input logic sch_ev_req_drop;
  input logic sch_ev_expiry;
  input logic sch_pick;
  input logic [HDR_TYPE_W-1:0] sch_pick_type;
  input logic [SEQ_W-1:0] sch_pick_seq;
  input logic [COUNT_W-1:0] sch_queue_count_q;
  input logic [REQ_DEPTH-1:0] sch_queue_live;
  input logic [REQ_DEPTH-1:0] sch_queue_same;
  input logic [2:0] sch_occ_q;
  input logic [2:0] sch_fifo_count_q;
  input logic [TIMER_W-1:0] sch_timer_q;
  input logic sch_expire;
  input logic [LIMIT_W-1:0] sch_run_q;

  // Beat position on the line and the next read beat
  logic [BEAT_W-1:0] line_beat_q;
  logic [BEAT_W-1:0] read_beat_q;
  logic [ SEQ_W-1:0] read_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_beat_q <= '0;
      read_beat_q <= '0;
      read_seq_q  <= '0;
    end else begin
      if (line_tx_valid && line_tx_ready) line_beat_q <= line_beat_q + 1'b1;
      if (sch_rd_valid) begin
        read_beat_q <= sch_rd_beat + 1'b1;
        read_seq_q  <= sch_rd_seq;
      end
    end
  end

  // Window after the ack of the same header
  wire [SEQ_W-1:0] sent_span = sch_send_seq - txb_base_seq;
  wire [SEQ_W-1:0] ack_span = rxo_peer_ack - txb_base_seq + 1'b1;
  wire ack_in_window = rxo_peer_ack_valid && (ack_span <= sent_span);
  wire [SEQ_W-1:0] released = ack_in_window ? ack_span : '0;
  wire [SEQ_W-1:0] req_place = rxo_peer_req_seq - txb_base_seq;
  wire req_held = (req_place < sent_span) && (req_place >= released);
  wire [TIMER_W-1:0] timeout_last = (cfg_replay_timeout == 0) ? '0 : cfg_replay_timeout - 1'b1;
  wire [LIMIT_W-1:0] limit = (cfg_replay_limit == 0) ? 8'd1 : cfg_replay_limit;

  // Line port
  a_line_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_tx_valid && !line_tx_ready |=> line_tx_valid && $stable(
      line_tx_data
  ) && $stable(
      line_tx_sof
  ));

  a_line_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) line_tx_valid |=> line_tx_valid);

  a_sof_on_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_tx_valid |-> line_tx_sof == (line_beat_q == 0));

  a_sof_clean :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({line_tx_valid, line_tx_sof}));

  // Beats in flight and the output FIFO
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sch_occ_q <= 5);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sch_fifo_count_q <= 4);

  // New flits are sent in order, and only once complete or in the cycle of
  // their last beat
  a_send_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_send_seq != $past(sch_send_seq) |->
      sch_send_seq == $past(sch_send_seq) + 1'b1 &&
      $past(sch_send_seq != txb_wr_seq || txb_take_last));

  // Replay buffer reads
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rd_valid && sch_rd_beat == 0 |->
      (sch_rd_seq - txb_base_seq) < sent_span &&
      (sch_rd_seq - txb_base_seq) < (txb_wr_seq - txb_base_seq));

  a_read_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rd_valid |-> sch_hold_valid && sch_hold_seq == sch_rd_seq);

  a_read_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rd_valid && sch_rd_beat != 0 |-> sch_rd_beat == read_beat_q && sch_rd_seq == read_seq_q);

  a_read_whole_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rd_valid && sch_rd_beat == 0 |-> read_beat_q == 0);

  a_hold_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_hold_valid && read_beat_q != 0 |-> sch_hold_seq == read_seq_q);

  a_hold_until_last_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_beat_q != 0 |-> sch_hold_valid);

  // Slot choice
  a_init_before_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_pick |-> (sch_pick_type == TYPE_INIT) == !rxo_link_up);

  a_nop_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_pick && sch_pick_type == TYPE_NOP |-> sch_pick_seq == sch_send_seq);

  a_nop_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_pick && sch_pick_type == TYPE_NOP |-> sch_send_seq == txb_wr_seq);

  a_pick_type :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pick |-> sch_pick_type != 2'd0);

  // Requests to send
  a_taken_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) sch_req_taken |-> rxo_req_valid);

  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) sch_req_taken |=> !sch_req_taken);

  // Selective queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sch_queue_count_q <= REQ_DEPTH);

  a_drop_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_peer_req_valid && !req_held |=> sch_ev_req_drop);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_peer_req_valid && req_held && rxo_peer_req_kind == REQ_SELECTIVE &&
      sch_queue_count_q == REQ_DEPTH && (&sch_queue_live) && !(|sch_queue_same) &&
      !(sch_pick && rxo_link_up) |=> sch_ev_req_drop);

  a_no_drop_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxo_peer_req_valid && req_held && sch_queue_count_q < REQ_DEPTH |=> !sch_ev_req_drop);

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !rxo_peer_req_valid |=> !sch_ev_req_drop);

  // Replay timer and retrain
  a_timer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      cfg_replay_timeout
  ) |-> sch_timer_q <= timeout_last);

  a_timer_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_send_seq == txb_base_seq |=> sch_timer_q == 0);

  a_timer_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    txb_ack_moved |=> sch_timer_q == 0 && sch_run_q == 0);

  a_expire_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_expire |-> !txb_ack_moved && sch_send_seq != txb_base_seq && sch_timer_q >= timeout_last);

  a_expire_counted :
  assert property (@(posedge clk) disable iff (!rst_n) sch_expire |=> sch_ev_expiry);

  a_expiry_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ev_expiry |-> $past(sch_expire));

  a_retrain_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_expire && sch_run_q + 1 >= limit |=> sch_retrain);

  a_retrain_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_retrain && !reg_retrain_clear |=> sch_retrain);

  a_retrain_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sch_retrain) |-> $past(sch_expire));

  a_retrain_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_retrain_clear && !sch_expire |=> !sch_retrain);

endmodule

bind acf_link_tx_sched acf_link_tx_sched_chk #(
    .LINE_W(LINE_W),
    .FLIT_BEATS(FLIT_BEATS),
    .SEQ_W(SEQ_W),
    .TX_FLITS(TX_FLITS),
    .RX_FLITS(RX_FLITS),
    .CRC_W(CRC_W),
    .CRC_POLY(CRC_POLY)
) u_acf_link_tx_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .line_tx_valid(line_tx_valid),
    .line_tx_ready(line_tx_ready),
    .line_tx_sof(line_tx_sof),
    .line_tx_data(line_tx_data),
    .txb_wr_seq(txb_wr_seq),
    .txb_take_last(txb_take_last),
    .txb_base_seq(txb_base_seq),
    .txb_ack_moved(txb_ack_moved),
    .sch_rd_valid(sch_rd_valid),
    .sch_rd_seq(sch_rd_seq),
    .sch_rd_beat(sch_rd_beat),
    .sch_send_seq(sch_send_seq),
    .sch_hold_valid(sch_hold_valid),
    .sch_hold_seq(sch_hold_seq),
    .rxo_req_valid(rxo_req_valid),
    .sch_req_taken(sch_req_taken),
    .rxo_link_up(rxo_link_up),
    .rxo_peer_ack_valid(rxo_peer_ack_valid),
    .rxo_peer_ack(rxo_peer_ack),
    .rxo_peer_req_valid(rxo_peer_req_valid),
    .rxo_peer_req_kind(rxo_peer_req_kind),
    .rxo_peer_req_seq(rxo_peer_req_seq),
    .cfg_replay_timeout(cfg_replay_timeout),
    .cfg_replay_limit(cfg_replay_limit),
    .reg_retrain_clear(reg_retrain_clear),
    .sch_retrain(sch_retrain),
    .sch_ev_req_drop(sch_ev_req_drop),
    .sch_ev_expiry(sch_ev_expiry),
    .sch_pick(sch_pick),
    .sch_pick_type(sch_pick_type),
    .sch_pick_seq(sch_pick_seq),
    .sch_queue_count_q(sch_queue_count_q),
    .sch_queue_live(sch_queue_live),
    .sch_queue_same(sch_queue_same),
    .sch_occ_q(sch_occ_q),
    .sch_fifo_count_q(sch_fifo_count_q),
    .sch_timer_q(sch_timer_q),
    .sch_expire(sch_expire),
    .sch_run_q(sch_run_q)
);
