// Transmit buffer of the link layer.
// Protocol beats are written straight into the replay RAM, FLIT_BEATS rows per
// flit at slot seq mod TX_FLITS, and every complete flit takes the next
// sequence number. Flits stay held from txb_base_seq up to txb_wr_seq until a
// cumulative ack from the peer releases them. The scheduler reads any beat
// back with a two-cycle latency.
module acf_link_tx_buf #(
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
    tx_in_data,
    rxo_peer_ack_valid,
    rxo_peer_ack,
    sch_send_seq,
    sch_hold_valid,
    sch_hold_seq,
    sch_rd_valid,
    sch_rd_seq,
    sch_rd_beat,
    txb_rd_data,
    txb_wr_seq,
    txb_take_last,
    txb_base_seq,
    txb_ack_moved,
    txb_ev_ack_err
);

  `include "acf_link_defs.vh"

  input wire clk;
  input wire rst_n;

  // Protocol transmit
  input wire tx_in_valid;
  output wire tx_in_ready;
  input wire [LINE_W-1:0] tx_in_data;

  // Peer acknowledgement
  input wire rxo_peer_ack_valid;
  input wire [SEQ_W-1:0] rxo_peer_ack;

  // Scheduler
  input wire [SEQ_W-1:0] sch_send_seq;
  input wire sch_hold_valid;
  input wire sch_rd_valid;
  input wire [BEAT_W-1:0] sch_rd_beat;
  // Only the slot bits of a held or read flit are used
  // verilator lint_off UNUSEDSIGNAL
  input wire [SEQ_W-1:0] sch_hold_seq;
  input wire [SEQ_W-1:0] sch_rd_seq;
  // verilator lint_on UNUSEDSIGNAL
  output wire [LINE_W-1:0] txb_rd_data;
  output wire [SEQ_W-1:0] txb_wr_seq;
  output wire txb_take_last;
  output wire [SEQ_W-1:0] txb_base_seq;
  output wire txb_ack_moved;
  output wire txb_ev_ack_err;

  localparam [SEQ_W-1:0] SEQ_ONE = {{(SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [SEQ_W-1:0] SEQ_FULL = TX_FLITS[SEQ_W-1:0];
  localparam [BEAT_W-1:0] BEAT_LAST = FLIT_BEATS[BEAT_W-1:0] - 1'b1;

  reg [SEQ_W-1:0] txb_wr_seq_q;
  reg [BEAT_W-1:0] txb_wr_beat_q;
  reg [SEQ_W-1:0] txb_base_seq_q;
  reg txb_ack_moved_q;
  reg txb_ready_q;
  reg txb_rd_pending_q;
  reg [LINE_W-1:0] txb_rd_data_q;

  // Intake
  wire txb_take = tx_in_valid && txb_ready_q;

  // The last-beat strobe leaves without a register, so that the scheduler can
  // give the flit the slot that starts in the cycle of its last beat.
  assign txb_take_last = txb_take && (txb_wr_beat_q == BEAT_LAST);

  wire [SEQ_W-1:0] txb_wr_seq_next = txb_take_last ? txb_wr_seq_q + SEQ_ONE : txb_wr_seq_q;
  wire [TX_ROW_W-1:0] txb_wr_row = {txb_wr_seq_q[TX_W-1:0], txb_wr_beat_q};

  // Acknowledgement window, with a - (base - 1) taken as a - base + 1
  wire [SEQ_W-1:0] txb_ack_span = rxo_peer_ack - txb_base_seq_q + SEQ_ONE;
  wire [SEQ_W-1:0] txb_sent_span = sch_send_seq - txb_base_seq_q;
  wire txb_ack_in_window = (txb_ack_span <= txb_sent_span);
  wire txb_ack_move = rxo_peer_ack_valid && txb_ack_in_window && (txb_ack_span != 0);

  // Ready for the next cycle. The slot about to be written must not belong to
  // a held flit, nor to the flit the scheduler is reading, which the peer may
  // have acknowledged while the read is under way.
  wire [SEQ_W-1:0] txb_held_next = txb_wr_seq_next - txb_base_seq_q;
  wire txb_full_next = (txb_held_next == SEQ_FULL);
  wire txb_hold_hit_next = sch_hold_valid && (sch_hold_seq[TX_W-1:0] == txb_wr_seq_next[TX_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_wr_seq_q <= {SEQ_W{1'b0}};
      txb_wr_beat_q <= {BEAT_W{1'b0}};
      txb_base_seq_q <= {SEQ_W{1'b0}};
      txb_ack_moved_q <= 1'b0;
      txb_ready_q <= 1'b0;
    end else begin
      if (txb_take) txb_wr_beat_q <= txb_wr_beat_q + 1'b1;
      txb_wr_seq_q <= txb_wr_seq_next;

      if (txb_ack_move) txb_base_seq_q <= rxo_peer_ack + SEQ_ONE;
      txb_ack_moved_q <= txb_ack_move;

      txb_ready_q <= !txb_full_next && !txb_hold_hit_next;
    end
  end

  // Replay RAM
  wire [TX_ROW_W-1:0] txb_rd_row = {sch_rd_seq[TX_W-1:0], sch_rd_beat};
  wire [  LINE_W-1:0] txb_ram_data;

  acf_ram_1r1w #(
      .WIDTH (LINE_W),
      .DEPTH (TX_ROWS),
      .ADDR_W(TX_ROW_W)
  ) u_replay_ram (
      .clk(clk),
      .wr_en(txb_take),
      .wr_addr(txb_wr_row),
      .wr_data(tx_in_data),
      .rd_en(sch_rd_valid),
      .rd_addr(txb_rd_row),
      .rd_data(txb_ram_data)
  );

  // The bank mux behind the RAM is registered once more, so the scheduler
  // sees the beat from a flop in the second cycle after its request.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) txb_rd_pending_q <= 1'b0;
    else txb_rd_pending_q <= sch_rd_valid;
  end

  always @(posedge clk) begin
    if (txb_rd_pending_q) txb_rd_data_q <= txb_ram_data;
  end

  assign tx_in_ready = txb_ready_q;
  assign txb_rd_data = txb_rd_data_q;
  assign txb_wr_seq = txb_wr_seq_q;
  assign txb_base_seq = txb_base_seq_q;
  assign txb_ack_moved = txb_ack_moved_q;

  // Counted in the cycle of the ack so the count stays within the event budget
  assign txb_ev_ack_err = rxo_peer_ack_valid && !txb_ack_in_window;

endmodule
