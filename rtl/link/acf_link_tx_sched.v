// Transmit scheduler of the link layer.
// Each flit slot is decided when its first beat is issued: an INIT before link
// up, else the oldest queued selective replay, the next flit of a go-back-N
// replay, the oldest unsent flit or a NOP. Payload beats come back from the
// replay buffer two cycles after their read, get the header and the CRC there,
// and pass through a short FIFO that holds them while the line is not ready.
module acf_link_tx_sched #(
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
    txb_rd_data,
    sch_rd_valid,
    sch_rd_seq,
    sch_rd_beat,
    sch_send_seq,
    sch_hold_valid,
    sch_hold_seq,
    rxo_ack,
    rxo_req_valid,
    rxo_req_kind,
    rxo_req_seq,
    sch_req_taken,
    rxo_link_up,
    rxo_init_seen,
    rxo_peer_ack_valid,
    rxo_peer_ack,
    rxo_peer_req_valid,
    rxo_peer_req_kind,
    rxo_peer_req_seq,
    cfg_replay_timeout,
    cfg_replay_limit,
    reg_retrain_clear,
    sch_retrain,
    sch_ev_payload,
    sch_ev_nop,
    sch_ev_replay,
    sch_ev_req_sel,
    sch_ev_req_gbn,
    sch_ev_req_drop,
    sch_ev_expiry
);

  `include "acf_link_defs.vh"

  input wire clk;
  input wire rst_n;

  // Line transmit
  output wire line_tx_valid;
  input wire line_tx_ready;
  output wire line_tx_sof;
  output wire [LINE_W-1:0] line_tx_data;

  // Transmit buffer
  input wire [SEQ_W-1:0] txb_wr_seq;
  input wire txb_take_last;
  input wire [SEQ_W-1:0] txb_base_seq;
  input wire txb_ack_moved;
  input wire [LINE_W-1:0] txb_rd_data;
  output wire sch_rd_valid;
  output wire [SEQ_W-1:0] sch_rd_seq;
  output wire [BEAT_W-1:0] sch_rd_beat;
  output wire [SEQ_W-1:0] sch_send_seq;
  output wire sch_hold_valid;
  output wire [SEQ_W-1:0] sch_hold_seq;

  // Receive order
  input wire [SEQ_W-1:0] rxo_ack;
  input wire rxo_req_valid;
  input wire rxo_req_kind;
  input wire [SEQ_W-1:0] rxo_req_seq;
  output wire sch_req_taken;
  input wire rxo_link_up;
  input wire rxo_init_seen;
  input wire rxo_peer_ack_valid;
  input wire [SEQ_W-1:0] rxo_peer_ack;
  input wire rxo_peer_req_valid;
  input wire rxo_peer_req_kind;
  input wire [SEQ_W-1:0] rxo_peer_req_seq;

  // Registers
  input wire [TIMER_W-1:0] cfg_replay_timeout;
  input wire [LIMIT_W-1:0] cfg_replay_limit;
  input wire reg_retrain_clear;
  output wire sch_retrain;
  output wire sch_ev_payload;
  output wire sch_ev_nop;
  output wire sch_ev_replay;
  output wire sch_ev_req_sel;
  output wire sch_ev_req_gbn;
  output wire sch_ev_req_drop;
  output wire sch_ev_expiry;

  // Beats issued and not yet taken by the line: three in the read pipeline,
  // up to four in the FIFO and one in the output register. Five keeps the
  // line busy at one beat a cycle without looking at line_tx_ready.
  localparam integer IN_FLIGHT = 5;
  localparam integer OCC_W = 3;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_PTR_W = 2;
  localparam integer COUNT_W = acf_link_clog2(REQ_DEPTH + 1);
  localparam integer INDEX_W = acf_link_clog2(REQ_DEPTH);

  // Event tags carried with beat 0 to the line
  localparam integer TAG_PAYLOAD = 0;
  localparam integer TAG_REPLAY = 1;
  localparam integer TAG_NOP = 2;
  localparam integer TAG_REQ_SEL = 3;
  localparam integer TAG_REQ_GBN = 4;
  localparam integer TAG_W = 5;

  localparam [SEQ_W-1:0] SEQ_ONE = {{(SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [SEQ_W-1:0] SEQ_ZERO = {SEQ_W{1'b0}};
  localparam [BEAT_W-1:0] BEAT_LAST = FLIT_BEATS[BEAT_W-1:0] - 1'b1;
  localparam [OCC_W-1:0] OCC_FULL = IN_FLIGHT[OCC_W-1:0];
  localparam [COUNT_W-1:0] QUEUE_FULL = REQ_DEPTH[COUNT_W-1:0];
  localparam [LIMIT_W-1:0] LIMIT_MAX = {LIMIT_W{1'b1}};

  integer i;

  // Slot decision state
  reg [SEQ_W-1:0] sch_send_q;
  reg [SEQ_W-1:0] sch_queue_q[0:REQ_DEPTH-1];
  reg [COUNT_W-1:0] sch_queue_count_q;
  reg sch_gbn_q;
  reg [SEQ_W-1:0] sch_gbn_ptr_q;
  reg [SEQ_W-1:0] sch_gbn_start_q;

  // Replay timer
  reg [TIMER_W-1:0] sch_timer_q;
  reg [LIMIT_W-1:0] sch_run_q;
  reg sch_retrain_q;

  // Issue stage: the flit whose beats are being issued
  reg [BEAT_W-1:0] sch_iss_beat_q;
  reg [HDR_TYPE_W-1:0] sch_iss_type_q;
  reg sch_iss_read_q;
  reg sch_iss_replay_q;
  reg [SEQ_W-1:0] sch_iss_seq_q;
  reg [OCC_W-1:0] sch_occ_q;

  // Read stage, the cycle of the buffer read, and the two after it
  reg sch_rd_valid_q;
  reg [SEQ_W-1:0] sch_rd_seq_q;
  reg [BEAT_W-1:0] sch_rd_beat_q;
  reg sch_hold_valid_q;
  reg [SEQ_W-1:0] sch_hold_seq_q;
  reg sch_tok_valid_q;
  reg [HDR_TYPE_W-1:0] sch_tok_type_q;
  reg sch_tok_replay_q;
  reg sch_tok_valid_s1;
  reg [HDR_TYPE_W-1:0] sch_tok_type_s1;
  reg sch_tok_read_s1;
  reg sch_tok_replay_s1;
  reg [SEQ_W-1:0] sch_tok_seq_s1;
  reg [BEAT_W-1:0] sch_tok_beat_s1;
  reg sch_tok_valid_s2;
  reg [HDR_TYPE_W-1:0] sch_tok_type_s2;
  reg sch_tok_read_s2;
  reg sch_tok_replay_s2;
  reg [SEQ_W-1:0] sch_tok_seq_s2;
  reg [BEAT_W-1:0] sch_tok_beat_s2;
  reg [CRC_W-1:0] sch_crc_q;

  // Output FIFO and line register
  reg [LINE_W-1:0] sch_fifo_data_q[0:FIFO_DEPTH-1];
  reg [FIFO_DEPTH-1:0] sch_fifo_sof_q;
  reg [TAG_W-1:0] sch_fifo_tag_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] sch_fifo_rd_q;
  reg [FIFO_PTR_W-1:0] sch_fifo_wr_q;
  reg [FIFO_PTR_W:0] sch_fifo_count_q;
  reg sch_out_valid_q;
  reg sch_out_sof_q;
  reg [LINE_W-1:0] sch_out_data_q;
  reg [TAG_W-1:0] sch_out_tag_q;

  // Events
  reg sch_ev_payload_q;
  reg sch_ev_nop_q;
  reg sch_ev_replay_q;
  reg sch_ev_req_sel_q;
  reg sch_ev_req_gbn_q;
  reg sch_ev_req_drop_q;
  reg sch_ev_expiry_q;

  // Held window as it will stand next cycle, after this cycle's peer ack.
  // Every read issues in the cycle after its decision, so the decision must
  // already see the release that the buffer applies at the end of this cycle.
  wire [SEQ_W-1:0] sch_sent_span = sch_send_q - txb_base_seq;
  wire [SEQ_W-1:0] sch_ack_span = rxo_peer_ack - txb_base_seq + SEQ_ONE;
  wire sch_ack_in = rxo_peer_ack_valid && (sch_ack_span <= sch_sent_span);
  wire [SEQ_W-1:0] sch_released = sch_ack_in ? sch_ack_span : SEQ_ZERO;
  wire [SEQ_W-1:0] sch_oldest = txb_base_seq + sch_released;
  wire sch_all_released = (sch_released == sch_sent_span);

  // Selective queue entries, kept in flit order. Entries released by an ack
  // form a prefix of the queue and leave it in the cycle of the ack.
  wire [SEQ_W-1:0] sch_req_place = rxo_peer_req_seq - txb_base_seq;
  wire sch_req_held = (sch_req_place < sch_sent_span) && (sch_req_place >= sch_released);
  wire [REQ_DEPTH-1:0] sch_queue_live;
  wire [REQ_DEPTH-1:0] sch_queue_before;
  wire [REQ_DEPTH-1:0] sch_queue_same;

  genvar g;
  generate
    for (g = 0; g < REQ_DEPTH; g = g + 1) begin : g_entry
      wire [SEQ_W-1:0] place = sch_queue_q[g] - txb_base_seq;
      assign sch_queue_live[g] = (g < sch_queue_count_q) && (place < sch_sent_span) &&
          (place >= sch_released);
      assign sch_queue_before[g] = (place < sch_req_place);
      assign sch_queue_same[g] = (sch_queue_q[g] == rxo_peer_req_seq);
    end
  endgenerate

  reg sch_queue_any;
  reg [INDEX_W-1:0] sch_queue_first;

  always @* begin
    sch_queue_any   = 1'b0;
    sch_queue_first = {INDEX_W{1'b0}};
    for (i = REQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (sch_queue_live[i]) begin
        sch_queue_any   = 1'b1;
        sch_queue_first = i[INDEX_W-1:0];
      end
    end
  end

  // Go-back-N replay: its next flit, or the oldest held one when the flits
  // in between have been released
  wire [SEQ_W-1:0] sch_gbn_place = sch_gbn_ptr_q - txb_base_seq;
  wire sch_gbn_ptr_held = (sch_gbn_place < sch_sent_span) && (sch_gbn_place >= sch_released);
  wire sch_gbn_skip = (sch_gbn_place != sch_sent_span) && !sch_all_released;
  wire sch_gbn_go = sch_gbn_q && (sch_gbn_ptr_held || sch_gbn_skip);
  wire [SEQ_W-1:0] sch_gbn_seq = sch_gbn_ptr_held ? sch_gbn_ptr_q : sch_oldest;
  wire [SEQ_W-1:0] sch_gbn_after = sch_gbn_seq + SEQ_ONE;

  // Slot decision, taken when beat 0 of a slot is issued. A flit can take the
  // slot in the cycle of its last beat, as each beat is written before its read.
  wire sch_issue = (sch_occ_q != OCC_FULL);
  wire sch_pick = sch_issue && (sch_iss_beat_q == {BEAT_W{1'b0}});
  wire sch_unsent = (sch_send_q != txb_wr_seq) || txb_take_last;
  wire sch_pick_queue = rxo_link_up && sch_queue_any;
  wire sch_pick_gbn = rxo_link_up && !sch_queue_any && sch_gbn_go;
  wire sch_pick_new = rxo_link_up && !sch_queue_any && !sch_gbn_go && sch_unsent;
  wire sch_pick_read = sch_pick_queue || sch_pick_gbn || sch_pick_new;
  wire sch_pick_replay = sch_pick_queue || sch_pick_gbn;
  wire [HDR_TYPE_W-1:0] sch_pick_type = !rxo_link_up ? TYPE_INIT :
      sch_pick_read ? TYPE_PAYLOAD : TYPE_NOP;
  wire [SEQ_W-1:0] sch_pick_seq = !rxo_link_up ? SEQ_ZERO :
      sch_pick_queue ? sch_queue_q[sch_queue_first] :
      sch_pick_gbn ? sch_gbn_seq : sch_send_q;

  // Queue update: released entries and the picked one leave from the front,
  // then a new request is merged or inserted in flit order
  wire sch_queue_take = sch_pick && sch_pick_queue;
  wire [COUNT_W-1:0] sch_queue_first_wide = {{(COUNT_W - INDEX_W) {1'b0}}, sch_queue_first};
  wire [COUNT_W-1:0] sch_queue_pop = !sch_queue_any ? sch_queue_count_q :
      sch_queue_first_wide + {{(COUNT_W - 1) {1'b0}}, sch_queue_take};
  wire [COUNT_W-1:0] sch_queue_kept = sch_queue_count_q - sch_queue_pop;

  // Loop indices are integers, so the positions are compared at that width
  wire [31:0] sch_queue_first_int = {{(32 - INDEX_W) {1'b0}}, sch_queue_first};
  wire [31:0] sch_queue_pop_int = {{(32 - COUNT_W) {1'b0}}, sch_queue_pop};
  reg [REQ_DEPTH-1:0] sch_queue_stays;
  reg [COUNT_W-1:0] sch_queue_slot;
  wire [31:0] sch_queue_slot_int = {{(32 - COUNT_W) {1'b0}}, sch_queue_slot};

  always @* begin
    sch_queue_slot = {COUNT_W{1'b0}};
    for (i = 0; i < REQ_DEPTH; i = i + 1) begin
      sch_queue_stays[i] = sch_queue_live[i] && !(sch_queue_take && sch_queue_first_int == i);
      if (sch_queue_stays[i] && sch_queue_before[i]) sch_queue_slot = sch_queue_slot + 1'b1;
    end
  end

  // Peer requests, checked against the window after the ack of their header
  wire sch_req_sel = rxo_peer_req_valid && (rxo_peer_req_kind == REQ_SELECTIVE);
  wire sch_req_gbn = rxo_peer_req_valid && (rxo_peer_req_kind == REQ_GO_BACK);
  wire sch_req_merged = |(sch_queue_stays & sch_queue_same);
  wire sch_req_full = (sch_queue_kept == QUEUE_FULL);
  wire sch_drop = rxo_peer_req_valid &&
      (!sch_req_held || (sch_req_sel && !sch_req_merged && sch_req_full));

  // Replay timer. The limit and timeout of 0 act as 1.
  wire sch_unacked = (sch_send_q != txb_base_seq);
  wire [TIMER_W-1:0] sch_timeout_last = (cfg_replay_timeout == {TIMER_W{1'b0}}) ?
      {TIMER_W{1'b0}} : cfg_replay_timeout - 1'b1;
  wire [LIMIT_W-1:0] sch_limit_last = (cfg_replay_limit == {LIMIT_W{1'b0}}) ?
      {LIMIT_W{1'b0}} : cfg_replay_limit - 1'b1;
  wire sch_expire = !txb_ack_moved && sch_unacked && (sch_timer_q >= sch_timeout_last);
  wire sch_retrain_set = sch_expire && (sch_run_q >= sch_limit_last);

  // An expiry overrides a peer go-back-N and swallows a selective request of
  // the same cycle: the replay it starts covers every held flit.
  wire sch_gbn_begin = sch_req_gbn && sch_req_held && !sch_expire &&
      !(sch_gbn_q && (sch_gbn_start_q == rxo_peer_req_seq));
  wire sch_queue_clear = sch_expire || sch_gbn_begin;
  wire sch_queue_push = sch_req_sel && sch_req_held && !sch_req_merged && !sch_req_full &&
      !sch_expire;

  reg [SEQ_W-1:0] sch_queue_next[0:REQ_DEPTH-1];

  always @* begin
    for (i = 0; i < REQ_DEPTH; i = i + 1) begin
      if (i + sch_queue_pop_int < REQ_DEPTH) sch_queue_next[i] = sch_queue_q[i+sch_queue_pop_int];
      else sch_queue_next[i] = sch_queue_q[i];
    end
    if (sch_queue_push) begin
      for (i = REQ_DEPTH - 1; i > 0; i = i - 1) begin
        if (i > sch_queue_slot_int) sch_queue_next[i] = sch_queue_next[i-1];
      end
      for (i = 0; i < REQ_DEPTH; i = i + 1) begin
        if (i == sch_queue_slot_int) sch_queue_next[i] = rxo_peer_req_seq;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_send_q <= {SEQ_W{1'b0}};
      sch_queue_count_q <= {COUNT_W{1'b0}};
      sch_gbn_q <= 1'b0;
      sch_gbn_ptr_q <= {SEQ_W{1'b0}};
      sch_gbn_start_q <= {SEQ_W{1'b0}};
    end else begin
      if (sch_pick && sch_pick_new) sch_send_q <= sch_send_q + SEQ_ONE;

      if (sch_queue_clear) sch_queue_count_q <= {COUNT_W{1'b0}};
      else sch_queue_count_q <= sch_queue_kept + {{(COUNT_W - 1) {1'b0}}, sch_queue_push};

      if (sch_expire) begin
        sch_gbn_q <= 1'b1;
        sch_gbn_ptr_q <= sch_oldest;
        sch_gbn_start_q <= sch_oldest;
      end else if (sch_gbn_begin) begin
        sch_gbn_q <= 1'b1;
        sch_gbn_ptr_q <= rxo_peer_req_seq;
        sch_gbn_start_q <= rxo_peer_req_seq;
      end else if (sch_pick && rxo_link_up && !sch_queue_any && sch_gbn_q) begin
        sch_gbn_ptr_q <= sch_gbn_after;
        sch_gbn_q <= sch_gbn_go && (sch_gbn_after != sch_send_q);
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < REQ_DEPTH; i = i + 1) sch_queue_q[i] <= sch_queue_next[i];
  end

  // Replay timer and sticky retrain; a set wins over a clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_timer_q <= {TIMER_W{1'b0}};
      sch_run_q <= {LIMIT_W{1'b0}};
      sch_retrain_q <= 1'b0;
    end else begin
      if (txb_ack_moved || !sch_unacked || sch_expire) sch_timer_q <= {TIMER_W{1'b0}};
      else sch_timer_q <= sch_timer_q + 1'b1;

      if (txb_ack_moved) sch_run_q <= {LIMIT_W{1'b0}};
      else if (sch_expire && sch_run_q != LIMIT_MAX) sch_run_q <= sch_run_q + 1'b1;

      if (sch_retrain_set) sch_retrain_q <= 1'b1;
      else if (reg_retrain_clear) sch_retrain_q <= 1'b0;
    end
  end

  // Issue one beat a cycle while fewer than IN_FLIGHT beats are on the way
  wire [HDR_TYPE_W-1:0] sch_tok_type = sch_pick ? sch_pick_type : sch_iss_type_q;
  wire sch_tok_read = sch_pick ? sch_pick_read : sch_iss_read_q;
  wire sch_tok_replay = sch_pick ? sch_pick_replay : sch_iss_replay_q;
  wire [SEQ_W-1:0] sch_tok_seq = sch_pick ? sch_pick_seq : sch_iss_seq_q;
  wire sch_flit_open = (sch_iss_beat_q != {BEAT_W{1'b0}}) && sch_iss_read_q;
  wire sch_out_take = sch_out_valid_q && line_tx_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_iss_beat_q <= {BEAT_W{1'b0}};
      sch_iss_type_q <= TYPE_NOP;
      sch_iss_read_q <= 1'b0;
      sch_iss_replay_q <= 1'b0;
      sch_iss_seq_q <= {SEQ_W{1'b0}};
      sch_occ_q <= {OCC_W{1'b0}};
      sch_rd_valid_q <= 1'b0;
      sch_rd_seq_q <= {SEQ_W{1'b0}};
      sch_rd_beat_q <= {BEAT_W{1'b0}};
      sch_hold_valid_q <= 1'b0;
      sch_hold_seq_q <= {SEQ_W{1'b0}};
      sch_tok_valid_q <= 1'b0;
      sch_tok_type_q <= TYPE_NOP;
      sch_tok_replay_q <= 1'b0;
    end else begin
      if (sch_issue) sch_iss_beat_q <= sch_iss_beat_q + 1'b1;
      if (sch_pick) begin
        sch_iss_type_q <= sch_pick_type;
        sch_iss_read_q <= sch_pick_read;
        sch_iss_replay_q <= sch_pick_replay;
        sch_iss_seq_q <= sch_pick_seq;
      end
      sch_occ_q <= sch_occ_q + {{(OCC_W - 1) {1'b0}}, sch_issue} -
          {{(OCC_W - 1) {1'b0}}, sch_out_take};

      sch_rd_valid_q <= sch_issue && sch_tok_read;
      sch_rd_seq_q <= sch_tok_seq;
      sch_rd_beat_q <= sch_iss_beat_q;
      sch_tok_valid_q <= sch_issue;
      sch_tok_type_q <= sch_tok_type;
      sch_tok_replay_q <= sch_tok_replay;

      // The hold spans from the first read to the last, with any stall
      if (sch_issue && sch_tok_read) begin
        sch_hold_valid_q <= 1'b1;
        sch_hold_seq_q   <= sch_tok_seq;
      end else if (!sch_flit_open) sch_hold_valid_q <= 1'b0;
    end
  end

  // Two stages while the buffer reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tok_valid_s1 <= 1'b0;
      sch_tok_valid_s2 <= 1'b0;
    end else begin
      sch_tok_valid_s1 <= sch_tok_valid_q;
      sch_tok_valid_s2 <= sch_tok_valid_s1;
    end
  end

  always @(posedge clk) begin
    sch_tok_type_s1 <= sch_tok_type_q;
    sch_tok_read_s1 <= sch_rd_valid_q;
    sch_tok_replay_s1 <= sch_tok_replay_q;
    sch_tok_seq_s1 <= sch_rd_seq_q;
    sch_tok_beat_s1 <= sch_rd_beat_q;
    sch_tok_type_s2 <= sch_tok_type_s1;
    sch_tok_read_s2 <= sch_tok_read_s1;
    sch_tok_replay_s2 <= sch_tok_replay_s1;
    sch_tok_seq_s2 <= sch_tok_seq_s1;
    sch_tok_beat_s2 <= sch_tok_beat_s1;
  end

  // Header, built with the ack and request of the receive half as they
  // stand when beat 0 leaves the read pipeline
  wire sch_first_s2 = (sch_tok_beat_s2 == {BEAT_W{1'b0}});
  wire sch_last_s2 = (sch_tok_beat_s2 == BEAT_LAST);
  wire sch_init_s2 = (sch_tok_type_s2 == TYPE_INIT);
  wire sch_req_s2 = !sch_init_s2 && rxo_req_valid;
  reg [HDR_W-1:0] sch_header_s2;

  always @* begin
    sch_header_s2 = {HDR_W{1'b0}};
    sch_header_s2[HDR_TYPE+:HDR_TYPE_W] = sch_tok_type_s2;
    sch_header_s2[HDR_INIT_SEEN] = sch_init_s2 && rxo_init_seen;
    sch_header_s2[HDR_REQ_VALID] = sch_req_s2;
    sch_header_s2[HDR_REQ_KIND] = sch_req_s2 && rxo_req_kind;
    sch_header_s2[HDR_SEQ+:SEQ_W] = sch_init_s2 ? SEQ_ZERO : sch_tok_seq_s2;
    sch_header_s2[HDR_ACK+:SEQ_W] = sch_init_s2 ? {SEQ_W{1'b1}} : rxo_ack;
    sch_header_s2[HDR_REQ_SEQ+:SEQ_W] = sch_req_s2 ? rxo_req_seq : SEQ_ZERO;
  end

  assign sch_req_taken = sch_tok_valid_s2 && sch_first_s2 && sch_req_s2;

  // Beat with its header; NOP and INIT bodies are zero
  wire [LINE_W-1:0] sch_body_s2 = sch_tok_read_s2 ? txb_rd_data : {LINE_W{1'b0}};
  wire [LINE_W-1:0] sch_beat_s2;

  generate
    if (HDR_W < LINE_W) begin : g_header_part
      assign sch_beat_s2 = sch_first_s2 ? {sch_body_s2[LINE_W-1:HDR_W], sch_header_s2} : sch_body_s2;
    end else begin : g_header_whole
      assign sch_beat_s2 = sch_first_s2 ? sch_header_s2 : sch_body_s2;
    end
  endgenerate

  // CRC over every beat, with the last beat's CRC field left out
  wire [CRC_W-1:0] sch_crc_start = sch_first_s2 ? {CRC_W{1'b1}} : sch_crc_q;
  wire [CRC_W-1:0] sch_crc_beat;
  wire [CRC_W-1:0] sch_crc_last;

  acf_link_crc #(
      .DATA_W(LINE_W),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_crc_beat (
      .crc_in (sch_crc_start),
      .data_in(sch_beat_s2),
      .crc_out(sch_crc_beat)
  );

  acf_link_crc #(
      .DATA_W(LAST_DATA_W),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_crc_last (
      .crc_in (sch_crc_q),
      .data_in(sch_beat_s2[LAST_DATA_W-1:0]),
      .crc_out(sch_crc_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sch_crc_q <= {CRC_W{1'b1}};
    else if (sch_tok_valid_s2 && !sch_last_s2) sch_crc_q <= sch_crc_beat;
  end

  wire [LINE_W-1:0] sch_line_s2 = sch_last_s2 ?
      {~sch_crc_last, sch_beat_s2[LAST_DATA_W-1:0]} : sch_beat_s2;

  wire [TAG_W-1:0] sch_tag_s2;
  assign sch_tag_s2[TAG_PAYLOAD] = sch_first_s2 && sch_tok_read_s2 && !sch_tok_replay_s2;
  assign sch_tag_s2[TAG_REPLAY] = sch_first_s2 && sch_tok_replay_s2;
  assign sch_tag_s2[TAG_NOP] = sch_first_s2 && !sch_tok_read_s2;
  assign sch_tag_s2[TAG_REQ_SEL] = sch_first_s2 && sch_req_s2 && !rxo_req_kind;
  assign sch_tag_s2[TAG_REQ_GBN] = sch_first_s2 && sch_req_s2 && rxo_req_kind;

  // Output FIFO and line register
  wire sch_out_free = !sch_out_valid_q || sch_out_take;
  wire sch_fifo_empty = (sch_fifo_count_q == {(FIFO_PTR_W + 1) {1'b0}});
  wire sch_fifo_pop = sch_out_free && !sch_fifo_empty;
  wire sch_fifo_push = sch_tok_valid_s2 && !(sch_out_free && sch_fifo_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fifo_rd_q <= {FIFO_PTR_W{1'b0}};
      sch_fifo_wr_q <= {FIFO_PTR_W{1'b0}};
      sch_fifo_count_q <= {(FIFO_PTR_W + 1) {1'b0}};
      sch_fifo_sof_q <= {FIFO_DEPTH{1'b0}};
      sch_out_valid_q <= 1'b0;
      sch_out_sof_q <= 1'b0;
      sch_out_data_q <= {LINE_W{1'b0}};
      sch_out_tag_q <= {TAG_W{1'b0}};
    end else begin
      if (sch_fifo_push) begin
        sch_fifo_sof_q[sch_fifo_wr_q] <= sch_first_s2;
        sch_fifo_wr_q <= sch_fifo_wr_q + 1'b1;
      end
      if (sch_fifo_pop) sch_fifo_rd_q <= sch_fifo_rd_q + 1'b1;
      sch_fifo_count_q <= sch_fifo_count_q + {{FIFO_PTR_W{1'b0}}, sch_fifo_push} -
          {{FIFO_PTR_W{1'b0}}, sch_fifo_pop};

      if (sch_out_free) begin
        sch_out_valid_q <= !sch_fifo_empty || sch_tok_valid_s2;
        if (!sch_fifo_empty) begin
          sch_out_sof_q  <= sch_fifo_sof_q[sch_fifo_rd_q];
          sch_out_data_q <= sch_fifo_data_q[sch_fifo_rd_q];
          sch_out_tag_q  <= sch_fifo_tag_q[sch_fifo_rd_q];
        end else begin
          sch_out_sof_q  <= sch_first_s2;
          sch_out_data_q <= sch_line_s2;
          sch_out_tag_q  <= sch_tag_s2;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sch_fifo_push) begin
      sch_fifo_data_q[sch_fifo_wr_q] <= sch_line_s2;
      sch_fifo_tag_q[sch_fifo_wr_q]  <= sch_tag_s2;
    end
  end

  // Counter events, one cycle after the port cycle or the cause
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ev_payload_q <= 1'b0;
      sch_ev_nop_q <= 1'b0;
      sch_ev_replay_q <= 1'b0;
      sch_ev_req_sel_q <= 1'b0;
      sch_ev_req_gbn_q <= 1'b0;
      sch_ev_req_drop_q <= 1'b0;
      sch_ev_expiry_q <= 1'b0;
    end else begin
      sch_ev_payload_q <= sch_out_take && sch_out_tag_q[TAG_PAYLOAD];
      sch_ev_nop_q <= sch_out_take && sch_out_tag_q[TAG_NOP];
      sch_ev_replay_q <= sch_out_take && sch_out_tag_q[TAG_REPLAY];
      sch_ev_req_sel_q <= sch_out_take && sch_out_tag_q[TAG_REQ_SEL];
      sch_ev_req_gbn_q <= sch_out_take && sch_out_tag_q[TAG_REQ_GBN];
      sch_ev_req_drop_q <= sch_drop;
      sch_ev_expiry_q <= sch_expire;
    end
  end

  assign line_tx_valid = sch_out_valid_q;
  assign line_tx_sof = sch_out_sof_q;
  assign line_tx_data = sch_out_data_q;
  assign sch_rd_valid = sch_rd_valid_q;
  assign sch_rd_seq = sch_rd_seq_q;
  assign sch_rd_beat = sch_rd_beat_q;
  assign sch_send_seq = sch_send_q;
  assign sch_hold_valid = sch_hold_valid_q;
  assign sch_hold_seq = sch_hold_seq_q;
  assign sch_retrain = sch_retrain_q;
  assign sch_ev_payload = sch_ev_payload_q;
  assign sch_ev_nop = sch_ev_nop_q;
  assign sch_ev_replay = sch_ev_replay_q;
  assign sch_ev_req_sel = sch_ev_req_sel_q;
  assign sch_ev_req_gbn = sch_ev_req_gbn_q;
  assign sch_ev_req_drop = sch_ev_req_drop_q;
  assign sch_ev_expiry = sch_ev_expiry_q;

endmodule
