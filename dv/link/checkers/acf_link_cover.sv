// Cover points of the link layer's test plan, bound into every acf_link
module acf_link_cover #(
    parameter integer LINE_W = 320,
    parameter integer FLIT_BEATS = 8,
    parameter integer SEQ_W = 10,
    parameter integer TX_FLITS = 128,
    parameter integer RX_FLITS = 64,
    parameter integer CRC_W = 64,
    parameter [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693
) (
    input logic clk,
    input logic rst_n,
    input logic tx_in_valid,
    input logic tx_in_ready,
    input logic retrain_req,
    input logic cfg_sel_en,

    // Transmit buffer and scheduler
    input logic [SEQ_W-1:0] txb_wr_seq,
    input logic [SEQ_W-1:0] txb_base_seq,
    input logic txb_ev_ack_err,
    input logic sch_pick,
    input logic sch_pick_new,
    input logic [SEQ_W-1:0] sch_send_q,
    input logic sch_req_sel,
    input logic sch_req_gbn,
    input logic sch_req_held,
    input logic sch_req_merged,
    input logic sch_req_full,
    input logic sch_drop,
    input logic sch_queue_push,
    input logic sch_gbn_begin,
    input logic sch_gbn_q,
    input logic [SEQ_W-1:0] sch_gbn_start_q,
    input logic [SEQ_W-1:0] rxo_peer_req_seq,
    input logic [3:0] sch_queue_count_q,
    input logic sch_expire,
    input logic sch_retrain_set,

    // Receive check and order
    input logic rxc_in_flit_q,
    input logic rxc_ev_stray,
    input logic rxo_good,
    input logic rxo_bad,
    input logic rxo_holding,
    input logic rxo_is_init,
    input logic rxo_init_bit,
    input logic rxo_init_seen_q,
    input logic rxo_link_up_q,
    input logic rxo_up_now,
    input logic rxo_traffic,
    input logic rxo_ignored,
    input logic rxo_peer_restart,
    input logic rxo_no_init,
    input logic rxo_dup,
    input logic rxo_ahead,
    input logic rxo_past_flit,
    input logic rxo_nop_past,
    input logic rxo_take_sel,
    input logic rxo_take_gbn,
    input logic [SEQ_W-1:0] rxo_d_q,
    input logic [SEQ_W-1:0] rxo_span,
    input logic rxo_ev_delivered
);

  localparam logic [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};

  logic [SEQ_W-1:0] held;
  logic sel_en_past;
  logic [SEQ_W-1:0] d_past;
  logic delivered_recently;
  logic [15:0] since_delivery;

  assign held = txb_wr_seq - txb_base_seq;

  // Last cycle's values and cycles since the last delivery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_en_past <= 1'b1;
      d_past <= '0;
      since_delivery <= 16'hffff;
    end else begin
      sel_en_past <= cfg_sel_en;
      d_past <= rxo_d_q;
      if (rxo_ev_delivered) since_delivery <= 16'd0;
      else if (since_delivery != 16'hffff) since_delivery <= since_delivery + 16'd1;
    end
  end

  // A delivery in the last 256 cycles counts as traffic in progress
  assign delivered_recently = since_delivery < 16'd256;

  // Error table, one point per row that a test can produce
  c_err_bad_flit :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_bad && rxo_link_up_q);

  c_err_stray_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rxc_ev_stray);

  c_err_before_init :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_ignored && !rxo_init_seen_q);

  c_err_init_after_up :
  cover property (@(posedge clk) disable iff (!rst_n)
    rxo_good && rxo_link_up_q && rxo_is_init && rxo_init_bit);

  c_err_peer_restart :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_peer_restart);

  c_err_no_init :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_no_init);

  c_err_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_dup);

  c_err_past_window :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_past_flit);

  c_err_nop_past_window :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_nop_past);

  c_err_not_written :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_ahead);

  c_err_request_not_held :
  cover property (@(posedge clk) disable iff (!rst_n) (sch_req_sel || sch_req_gbn) && !sch_req_held);

  c_err_queue_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_req_sel && sch_req_held && !sch_req_merged && sch_req_full);

  c_err_ack_outside :
  cover property (@(posedge clk) disable iff (!rst_n) txb_ev_ack_err);

  c_err_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) tx_in_valid && !tx_in_ready && rxo_link_up_q);

  c_err_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) sch_expire);

  c_err_replay_limit :
  cover property (@(posedge clk) disable iff (!rst_n) sch_retrain_set);

  // Requests sent, taken and dropped
  c_req_sent_selective :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_take_sel);

  c_req_sent_go_back :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_take_gbn);

  c_req_selective_taken :
  cover property (@(posedge clk) disable iff (!rst_n) sch_queue_push);

  c_req_selective_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) sch_req_sel && sch_drop);

  c_req_selective_merged :
  cover property (@(posedge clk) disable iff (!rst_n) sch_req_sel && sch_req_held && sch_req_merged);

  c_req_go_back_taken :
  cover property (@(posedge clk) disable iff (!rst_n) sch_gbn_begin);

  c_req_go_back_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) sch_req_gbn && sch_drop);

  c_req_go_back_running :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_req_gbn && sch_req_held && sch_gbn_q && sch_gbn_start_q == rxo_peer_req_seq);

  c_req_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) sch_queue_count_q == 4'd8);

  // Buffers at their limits
  c_rx_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_span == SEQ_W'(RX_FLITS));

  c_tx_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == SEQ_W'(TX_FLITS));

  // Timer, retrain and wrap
  c_expiry_in_replay :
  cover property (@(posedge clk) disable iff (!rst_n) sch_expire && sch_gbn_q);

  c_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(retrain_req));

  c_tx_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_pick && sch_pick_new && sch_send_q == SEQ_LAST);

  c_rx_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) d_past == SEQ_LAST && rxo_d_q == '0);

  // SEL_EN turned off and on while flits are being delivered
  c_sel_en_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    sel_en_past && !cfg_sel_en && rxo_link_up_q && delivered_recently);

  c_sel_en_on :
  cover property (@(posedge clk) disable iff (!rst_n)
    !sel_en_past && cfg_sel_en && rxo_link_up_q && delivered_recently);

  // Link start
  c_init_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
    rxo_bad && !rxo_holding && !rxo_init_seen_q);

  c_init_seen_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
    rxo_bad && rxo_init_seen_q && !rxo_link_up_q);

  c_up_by_init :
  cover property (@(posedge clk) disable iff (!rst_n) !rxo_link_up_q && rxo_up_now && !rxo_traffic);

  c_up_by_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) !rxo_link_up_q && rxo_traffic);

  c_full_line_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_good && rxo_holding && !rxo_is_init);

  c_old_init_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) rxo_good && rxo_holding && rxo_is_init);

  c_holdoff_end_in_flit :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(rxo_holding) && rxc_in_flit_q);

endmodule

bind acf_link acf_link_cover #(
    .LINE_W(LINE_W),
    .FLIT_BEATS(FLIT_BEATS),
    .SEQ_W(SEQ_W),
    .TX_FLITS(TX_FLITS),
    .RX_FLITS(RX_FLITS),
    .CRC_W(CRC_W),
    .CRC_POLY(CRC_POLY)
) u_acf_link_cover (
    .clk(clk),
    .rst_n(rst_n),
    .tx_in_valid(tx_in_valid),
    .tx_in_ready(tx_in_ready),
    .retrain_req(retrain_req),
    .cfg_sel_en(cfg_sel_en),
    .txb_wr_seq(txb_wr_seq),
    .txb_base_seq(txb_base_seq),
    .txb_ev_ack_err(txb_ev_ack_err),
    .sch_pick(u_tx_sched.sch_pick),
    .sch_pick_new(u_tx_sched.sch_pick_new),
    .sch_send_q(u_tx_sched.sch_send_q),
    .sch_req_sel(u_tx_sched.sch_req_sel),
    .sch_req_gbn(u_tx_sched.sch_req_gbn),
    .sch_req_held(u_tx_sched.sch_req_held),
    .sch_req_merged(u_tx_sched.sch_req_merged),
    .sch_req_full(u_tx_sched.sch_req_full),
    .sch_drop(u_tx_sched.sch_drop),
    .sch_queue_push(u_tx_sched.sch_queue_push),
    .sch_gbn_begin(u_tx_sched.sch_gbn_begin),
    .sch_gbn_q(u_tx_sched.sch_gbn_q),
    .sch_gbn_start_q(u_tx_sched.sch_gbn_start_q),
    .rxo_peer_req_seq(rxo_peer_req_seq),
    .sch_queue_count_q(u_tx_sched.sch_queue_count_q),
    .sch_expire(u_tx_sched.sch_expire),
    .sch_retrain_set(u_tx_sched.sch_retrain_set),
    .rxc_in_flit_q(u_rx_check.rxc_in_flit_q),
    .rxc_ev_stray(rxc_ev_stray),
    .rxo_good(u_rx_order.rxo_good),
    .rxo_bad(u_rx_order.rxo_bad),
    .rxo_holding(u_rx_order.rxo_holding),
    .rxo_is_init(u_rx_order.rxo_is_init),
    .rxo_init_bit(rxc_res[RES_INIT_SEEN]),
    .rxo_init_seen_q(u_rx_order.rxo_init_seen_q),
    .rxo_link_up_q(u_rx_order.rxo_link_up_q),
    .rxo_up_now(u_rx_order.rxo_up_now),
    .rxo_traffic(u_rx_order.rxo_traffic),
    .rxo_ignored(u_rx_order.rxo_ignored),
    .rxo_peer_restart(u_rx_order.rxo_peer_restart),
    .rxo_no_init(u_rx_order.rxo_no_init),
    .rxo_dup(u_rx_order.rxo_dup),
    .rxo_ahead(u_rx_order.rxo_ahead),
    .rxo_past_flit(u_rx_order.rxo_past_flit),
    .rxo_nop_past(u_rx_order.rxo_nop_past),
    .rxo_take_sel(u_rx_order.rxo_take_sel),
    .rxo_take_gbn(u_rx_order.rxo_take_gbn),
    .rxo_d_q(u_rx_order.rxo_d_q),
    .rxo_span(u_rx_order.rxo_span),
    .rxo_ev_delivered(rxo_ev_delivered)
);
