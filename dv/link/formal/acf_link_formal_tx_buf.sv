// Proof harness: the transmit buffer alone, under the scheduler's guarantees
module acf_link_formal_tx_buf #(
    parameter integer LINE_W = 32,
    parameter integer FLIT_BEATS = 2,
    parameter integer SEQ_W = 4,
    parameter integer TX_FLITS = 4,
    parameter integer RX_FLITS = 4,
    parameter integer CRC_W = 8,
    parameter [63:0] CRC_POLY = 64'h07
) (
    clk,
    tx_in_valid,
    tx_in_data,
    rxo_peer_ack_valid,
    rxo_peer_ack,
    sch_send_seq,
    sch_hold_valid,
    sch_hold_seq,
    sch_rd_valid,
    sch_rd_seq,
    sch_rd_beat
);

  `include "acf_link_defs.vh"

  input logic clk;
  input logic tx_in_valid;
  input logic [LINE_W-1:0] tx_in_data;
  input logic rxo_peer_ack_valid;
  input logic [SEQ_W-1:0] rxo_peer_ack;
  input logic [SEQ_W-1:0] sch_send_seq;
  input logic sch_hold_valid;
  input logic [SEQ_W-1:0] sch_hold_seq;
  input logic sch_rd_valid;
  input logic [SEQ_W-1:0] sch_rd_seq;
  input logic [BEAT_W-1:0] sch_rd_beat;

  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic tx_in_ready;
  logic [LINE_W-1:0] txb_rd_data;
  logic [SEQ_W-1:0] txb_wr_seq;
  logic txb_take_last;
  logic [SEQ_W-1:0] txb_base_seq;
  logic txb_ack_moved;
  logic txb_ev_ack_err;

  acf_link_tx_buf #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_tx_buf (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(tx_in_valid),
      .tx_in_ready(tx_in_ready),
      .tx_in_data(tx_in_data),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .sch_send_seq(sch_send_seq),
      .sch_hold_valid(sch_hold_valid),
      .sch_hold_seq(sch_hold_seq),
      .sch_rd_valid(sch_rd_valid),
      .sch_rd_seq(sch_rd_seq),
      .sch_rd_beat(sch_rd_beat),
      .txb_rd_data(txb_rd_data),
      .txb_wr_seq(txb_wr_seq),
      .txb_take_last(txb_take_last),
      .txb_base_seq(txb_base_seq),
      .txb_ack_moved(txb_ack_moved),
      .txb_ev_ack_err(txb_ev_ack_err)
  );

  // Last cycle's values
  logic past_valid = 1'b0;
  logic [SEQ_W-1:0] send_q;
  logic [SEQ_W-1:0] wr_q;
  logic take_last_q;
  logic [SEQ_W-1:0] base_q;
  logic hold_valid_q;
  logic [SEQ_W-1:0] hold_seq_q;
  logic ack_valid_q;
  logic [SEQ_W-1:0] ack_q;

  always @(posedge clk) begin
    past_valid <= rst_n;
    send_q <= sch_send_seq;
    wr_q <= txb_wr_seq;
    take_last_q <= txb_take_last;
    base_q <= txb_base_seq;
    hold_valid_q <= sch_hold_valid;
    hold_seq_q <= sch_hold_seq;
    ack_valid_q <= rxo_peer_ack_valid;
    ack_q <= rxo_peer_ack;
  end

  // Scheduler guarantees, each also asserted in simulation: the send
  // pointer starts at 0 and steps by one only over a complete flit or one
  // whose last beat is being taken
  // (a_send_step in the scheduler's checker), and a hold starts only on a
  // flit held in the cycle before (a_sched_hold_on_held)
  logic hold_start;

  assign hold_start = sch_hold_valid && !(hold_valid_q && hold_seq_q == sch_hold_seq);

  always @* begin
    if (!past_valid) begin
      assume (sch_send_seq == '0);
      assume (!sch_hold_valid);
    end else begin
      assume (sch_send_seq == send_q ||
              (sch_send_seq == send_q + 1'b1 && (send_q != wr_q || take_last_q)));
      assume (!hold_start || SEQ_W'(sch_hold_seq - base_q) < SEQ_W'(txb_wr_seq - base_q));
    end
  end

  // Held and sent spans
  logic [SEQ_W-1:0] held;
  logic [SEQ_W-1:0] sent;
  logic [SEQ_W-1:0] released;
  logic take;

  assign held = txb_wr_seq - txb_base_seq;
  assign sent = sch_send_seq - txb_base_seq;
  assign released = txb_base_seq - base_q;
  assign take = tx_in_valid && tx_in_ready;

  always @(posedge clk) begin
    if (rst_n) begin
      // Window
      assert (held <= TX_FLITS);
      assert (sent <= held);

      // A flit is released only by an ack that covers it, and only once
      // it was sent
      if (past_valid && txb_base_seq != base_q) begin
        assert (ack_valid_q && txb_base_seq == ack_q + 1'b1);
        assert (released <= SEQ_W'(send_q - base_q));
      end

      // No write into a held flit or into the flit being read
      assert (!take || held < TX_FLITS);
      assert (!(take && sch_hold_valid) || sch_hold_seq[TX_W-1:0] != txb_wr_seq[TX_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (take && held == TX_FLITS - 1 && tx_in_valid);
      cover (past_valid && released == SEQ_W'(2));
      cover (sent == TX_FLITS);
    end
  end

endmodule
