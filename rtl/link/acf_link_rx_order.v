// Receive window of the link layer. Each payload flit is gated at beat 0
// against D and the valid and claimed bits of its slot, and a flit that passes
// claims the slot and writes its rows into the receive buffer. When the check
// result of a flit arrives, the unit decides it against the window, and a
// delivery engine sends the valid slot at D to the protocol port two beats
// per cycle. The ack and the request to send are picked from a registered
// copy of the window, so they trail the window by two cycles.
module acf_link_rx_order #(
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
    rxc_wr_data,
    rxc_res_valid,
    rxc_res,
    rx_out_valid,
    rx_out_sof,
    rx_out_data,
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
    cfg_sel_en,
    cfg_req_timeout,
    cfg_init_holdoff,
    rxo_ev_delivered,
    rxo_ev_bad,
    rxo_ev_dup,
    rxo_ev_ignored,
    rxo_ev_past,
    rxo_ev_peer_restart,
    rxo_ev_no_init
);

  `include "acf_link_defs.vh"

  // Flits between their gate and their result. At most three are in flight
  // when every beat is a SOF that cuts the flit before it.
  localparam integer CLAIMS = 4;
  localparam integer CLAIM_W = 2;

  localparam integer BEHIND_START = SEQ_NUMS - TX_FLITS;
  localparam integer LAST_ROW_INDEX = ROWS_PER_FLIT - 1;
  localparam [SEQ_W-1:0] WINDOW = RX_FLITS[SEQ_W-1:0];
  localparam [SEQ_W-1:0] BEHIND = BEHIND_START[SEQ_W-1:0];
  localparam [ROWSEL_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROWSEL_W-1:0];
  localparam [TIMER_W:0] RESULT_DELAY = 3;

  input wire clk;
  input wire rst_n;

  // Write gate and rows from the receive check
  input wire rxc_gate_valid;
  input wire [SEQ_W-1:0] rxc_gate_seq;
  output wire rxo_gate_ok;
  input wire rxc_wr_valid;
  input wire [RX_ROW_W-1:0] rxc_wr_row;
  input wire [OUT_W-1:0] rxc_wr_data;

  // Flit results
  input wire rxc_res_valid;
  input wire [RES_W-1:0] rxc_res;

  // Protocol receive
  output wire rx_out_valid;
  output wire rx_out_sof;
  output wire [OUT_W-1:0] rx_out_data;

  // To the transmit half
  output wire [SEQ_W-1:0] rxo_ack;
  output wire rxo_req_valid;
  output wire rxo_req_kind;
  output wire [SEQ_W-1:0] rxo_req_seq;
  input wire sch_req_taken;
  output wire rxo_link_up;
  output wire rxo_init_seen;
  output wire rxo_peer_ack_valid;
  output wire [SEQ_W-1:0] rxo_peer_ack;
  output wire rxo_peer_req_valid;
  output wire rxo_peer_req_kind;
  output wire [SEQ_W-1:0] rxo_peer_req_seq;

  // Registers
  input wire cfg_sel_en;
  input wire [TIMER_W-1:0] cfg_req_timeout;
  input wire [TIMER_W-1:0] cfg_init_holdoff;
  output wire rxo_ev_delivered;
  output wire rxo_ev_bad;
  output wire rxo_ev_dup;
  output wire rxo_ev_ignored;
  output wire rxo_ev_past;
  output wire rxo_ev_peer_restart;
  output wire rxo_ev_no_init;

  // Window state
  reg [SEQ_W-1:0] rxo_d_q;
  reg [SEQ_W-1:0] rxo_h_q;
  reg [RX_FLITS-1:0] rxo_valid_q;
  reg [RX_FLITS-1:0] rxo_claimed_q;
  reg [RX_FLITS-1:0] rxo_requested_q;
  reg rxo_init_seen_q;
  reg rxo_link_up_q;

  // Claim queue
  reg [RX_W-1:0] rxo_claim_slot_q[0:CLAIMS-1];
  reg [CLAIM_W-1:0] rxo_claim_wr_q;
  reg [CLAIM_W-1:0] rxo_claim_rd_q;
  reg [CLAIM_W:0] rxo_claim_count_q;

  // Request state and re-request timer
  reg rxo_h_due_q;
  reg rxo_gbn_due_q;
  reg rxo_gbn_armed_q;
  reg [TIMER_W-1:0] rxo_timer_q;

  // Request picker
  reg [RX_FLITS-1:0] rxo_hole_s1;
  reg [RX_FLITS-1:0] rxo_pick_s1;
  reg [SEQ_W-1:0] rxo_d_s1;
  reg [SEQ_W-1:0] rxo_h_s1;
  reg [SEQ_W-1:0] rxo_ack_q;
  reg [SEQ_W-1:0] rxo_ack_prev_q;
  reg rxo_req_valid_q;
  reg rxo_req_kind_q;
  reg rxo_req_h_q;
  reg [SEQ_W-1:0] rxo_req_seq_q;

  // Delivery
  reg rxo_busy_q;
  reg [ROWSEL_W-1:0] rxo_row_q;
  reg [RX_W-1:0] rxo_out_slot_q;
  reg rxo_out_valid_s1;
  reg rxo_out_sof_s1;
  reg rxo_out_valid_q;
  reg rxo_out_sof_q;
  reg [OUT_W-1:0] rxo_out_data_q;

  // Pulses
  reg rxo_peer_ack_valid_q;
  reg [SEQ_W-1:0] rxo_peer_ack_q;
  reg rxo_peer_req_valid_q;
  reg rxo_peer_req_kind_q;
  reg [SEQ_W-1:0] rxo_peer_req_seq_q;
  reg rxo_ev_bad_q;
  reg rxo_ev_dup_q;
  reg rxo_ev_ignored_q;
  reg rxo_ev_past_q;
  reg rxo_ev_peer_restart_q;
  reg rxo_ev_no_init_q;

  wire [SEQ_W-1:0] rxo_span;
  wire [RX_W-1:0] rxo_d_slot;
  wire [RX_W-1:0] rxo_h_slot;
  reg [RX_FLITS-1:0] rxo_in_window;
  wire [RX_FLITS-1:0] rxo_hole;
  wire rxo_any_hole;
  wire rxo_room;

  wire [RX_W-1:0] rxo_gate_slot;
  wire [SEQ_W-1:0] rxo_gate_offset;
  wire rxo_claim_push;
  wire rxo_claim_pop;
  wire [RX_W-1:0] rxo_claim_head;

  wire [HDR_TYPE_W-1:0] rxo_res_type;
  wire [SEQ_W-1:0] rxo_res_seq;
  wire [SEQ_W-1:0] rxo_res_offset;
  wire rxo_good;
  wire rxo_bad;
  wire rxo_is_payload;
  wire rxo_is_nop;
  wire rxo_is_init;
  wire rxo_first_init;
  wire rxo_traffic;
  wire rxo_up_now;
  wire rxo_ignored;
  wire rxo_peer_restart;
  wire rxo_no_init;
  wire rxo_below_h;
  wire rxo_behind;
  wire rxo_in_range;
  wire rxo_accept;
  wire rxo_dup;
  wire rxo_ahead;
  wire rxo_past_flit;
  wire rxo_nop_grow;
  wire rxo_nop_past;
  wire rxo_past;
  wire rxo_h_ask;
  reg [SEQ_W-1:0] rxo_h_next;

  wire rxo_deliver_start;
  wire rxo_rd_en;
  wire [RX_ROW_W-1:0] rxo_rd_row;
  wire [OUT_W-1:0] rxo_rd_data;

  wire rxo_take;
  wire rxo_take_gbn;
  wire rxo_take_sel;
  wire rxo_take_h;
  wire [SEQ_W-1:0] rxo_take_offset;
  wire [RX_W-1:0] rxo_req_slot;
  wire rxo_take_in;
  wire [RX_FLITS-1:0] rxo_mark;
  wire [RX_FLITS-1:0] rxo_accept_bit;
  wire [RX_FLITS-1:0] rxo_claim_bit;
  wire [RX_FLITS-1:0] rxo_release_bit;
  wire [RX_FLITS-1:0] rxo_deliver_bit;
  wire [RX_FLITS-1:0] rxo_h_bit;
  wire [RX_FLITS-1:0] rxo_take_bit;
  wire [RX_FLITS-1:0] rxo_requested_next;

  wire rxo_timer_run;
  wire rxo_timer_last;
  wire rxo_ack_moved;
  wire rxo_expire;

  wire rxo_hole_found;
  wire [RX_W-1:0] rxo_hole_index;
  wire rxo_pick_found;
  wire [RX_W-1:0] rxo_pick_index;
  wire [SEQ_W-1:0] rxo_first_missing;
  wire [SEQ_W-1:0] rxo_ack_next;
  wire [SEQ_W-1:0] rxo_pick_seq;
  reg rxo_req_valid_next;
  reg rxo_req_kind_next;
  reg rxo_req_h_next;
  reg [SEQ_W-1:0] rxo_req_seq_next;

  function [RX_FLITS-1:0] one_hot;
    input [RX_W-1:0] slot;
    begin
      one_hot = {{(RX_FLITS - 1) {1'b0}}, 1'b1} << slot;
    end
  endfunction

  // Bit j of the result is bit (j + by) mod RX_FLITS of the input, so bit 0
  // is the slot of D
  function [RX_FLITS-1:0] rotate;
    input [RX_FLITS-1:0] bits;
    input [RX_W-1:0] by;
    reg [RX_W:0] back;
    begin
      back   = {1'b1, {RX_W{1'b0}}} - {1'b0, by};
      rotate = (bits >> by) | (bits << back);
    end
  endfunction

  // Lowest set bit, with a found flag on top. The lowest bit is isolated
  // with an increment and then encoded by OR trees, to avoid a priority
  // chain across the whole window.
  function [RX_W:0] first_set;
    input [RX_FLITS-1:0] bits;
    reg [RX_FLITS-1:0] lowest;
    integer j;
    integer b;
    begin
      lowest = bits & (~bits + 1'b1);
      first_set = {|bits, {RX_W{1'b0}}};
      for (b = 0; b < RX_W; b = b + 1) begin
        for (j = 0; j < RX_FLITS; j = j + 1) begin
          if (j[b]) first_set[b] = first_set[b] | lowest[j];
        end
      end
    end
  endfunction

  // Window view
  assign rxo_span = rxo_h_q - rxo_d_q;
  assign rxo_d_slot = rxo_d_q[RX_W-1:0];
  assign rxo_h_slot = rxo_h_q[RX_W-1:0];
  assign rxo_hole = rxo_in_window & ~rxo_valid_q;
  assign rxo_any_hole = |rxo_hole;
  assign rxo_room = rxo_span < WINDOW;

  always @* begin : p_in_window
    integer i;
    reg [RX_W-1:0] offset;
    for (i = 0; i < RX_FLITS; i = i + 1) begin
      offset = i[RX_W-1:0] - rxo_d_slot;
      rxo_in_window[i] = {{(SEQ_W - RX_W) {1'b0}}, offset} < rxo_span;
    end
  end

  // Write gate
  assign rxo_gate_slot = rxc_gate_seq[RX_W-1:0];
  assign rxo_gate_offset = rxc_gate_seq - rxo_d_q;
  assign rxo_gate_ok = rxc_gate_valid && rxo_init_seen_q && (rxo_gate_offset < WINDOW) &&
      !rxo_valid_q[rxo_gate_slot] && !rxo_claimed_q[rxo_gate_slot];

  // Claim queue. The header fields of a bad result are not to be trusted,
  // so the slot that a flit claimed is kept here until its result.
  assign rxo_claim_push = rxo_gate_ok;
  assign rxo_claim_pop = rxc_res_valid && rxc_res[RES_WRITTEN];
  assign rxo_claim_head = rxo_claim_slot_q[rxo_claim_rd_q];

  always @(posedge clk) begin
    if (rxo_claim_push) rxo_claim_slot_q[rxo_claim_wr_q] <= rxo_gate_slot;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_claim_wr_q <= {CLAIM_W{1'b0}};
      rxo_claim_rd_q <= {CLAIM_W{1'b0}};
      rxo_claim_count_q <= {(CLAIM_W + 1) {1'b0}};
    end else begin
      if (rxo_claim_push) rxo_claim_wr_q <= rxo_claim_wr_q + 1'b1;
      if (rxo_claim_pop) rxo_claim_rd_q <= rxo_claim_rd_q + 1'b1;
      if (rxo_claim_push && !rxo_claim_pop) rxo_claim_count_q <= rxo_claim_count_q + 1'b1;
      else if (!rxo_claim_push && rxo_claim_pop) rxo_claim_count_q <= rxo_claim_count_q - 1'b1;
    end
  end

  // Flit decision
  assign rxo_res_type = rxc_res[RES_TYPE+:HDR_TYPE_W];
  assign rxo_res_seq = rxc_res[RES_SEQ+:SEQ_W];
  assign rxo_res_offset = rxo_res_seq - rxo_d_q;
  assign rxo_good = rxc_res_valid && rxc_res[RES_GOOD];
  assign rxo_bad = rxc_res_valid && !rxc_res[RES_GOOD];
  assign rxo_is_payload = rxo_res_type == TYPE_PAYLOAD;
  assign rxo_is_nop = rxo_res_type == TYPE_NOP;
  assign rxo_is_init = rxo_res_type == TYPE_INIT;

  // Hold-off after reset. Flits sent before the reset may still be in the
  // line, an old INIT among them, so nothing counts until INIT_HOLDOFF cycles
  // have passed since reset at the flit's last beat, three cycles before its
  // result.
  // Once over it stays over, so a later register write cannot start it again.
  reg [TIMER_W:0] rxo_holdoff_count_q;
  reg rxo_holdoff_over_q;
  wire rxo_holding;

  assign rxo_holding = !rxo_holdoff_over_q &&
      (rxo_holdoff_count_q < {1'b0, cfg_init_holdoff} + RESULT_DELAY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_holdoff_count_q <= {(TIMER_W + 1) {1'b0}};
      rxo_holdoff_over_q <= 1'b0;
    end else if (rxo_holding) begin
      rxo_holdoff_count_q <= rxo_holdoff_count_q + 1'b1;
    end else begin
      rxo_holdoff_over_q <= 1'b1;
    end
  end

  // Link start
  assign rxo_first_init = rxo_good && !rxo_holding && rxo_is_init && !rxo_init_seen_q;
  assign rxo_traffic = rxo_good && rxo_init_seen_q && (rxo_is_payload || rxo_is_nop);
  assign rxo_up_now = (rxo_good && !rxo_holding && rxo_is_init && rxc_res[RES_INIT_SEEN]) ||
      rxo_traffic;
  assign rxo_ignored = rxo_good && (rxo_holding ||
      (rxo_init_seen_q ? (rxo_link_up_q && rxo_is_init) : !rxo_is_init));

  // Reset of one end alone. A peer's seen bit only clears at its reset, and a
  // peer sends payload or NOP only after it has seen our INIT, so either case
  // means that one end restarted without the other.
  assign rxo_peer_restart = rxo_good && rxo_link_up_q && rxo_is_init &&
      !rxc_res[RES_INIT_SEEN];
  assign rxo_no_init = rxo_good && !rxo_holding && !rxo_init_seen_q &&
      (rxo_is_payload || rxo_is_nop);

  // Payload and NOP rules
  assign rxo_below_h = rxo_res_offset < rxo_span;
  assign rxo_behind = rxo_res_offset >= BEHIND;
  assign rxo_in_range = rxo_res_offset < WINDOW;
  assign rxo_accept = rxo_traffic && rxo_is_payload && rxc_res[RES_WRITTEN];
  assign rxo_dup = rxo_traffic && rxo_is_payload && !rxc_res[RES_WRITTEN] &&
      (rxo_behind || rxo_below_h);
  assign rxo_ahead = rxo_traffic && rxo_is_payload && !rxc_res[RES_WRITTEN] && !rxo_behind &&
      !rxo_below_h && rxo_in_range;
  assign rxo_past_flit = rxo_traffic && rxo_is_payload && !rxc_res[RES_WRITTEN] && !rxo_behind &&
      !rxo_in_range;
  assign rxo_nop_grow = rxo_traffic && rxo_is_nop && (rxo_res_offset <= WINDOW) &&
      (rxo_res_offset > rxo_span);
  assign rxo_nop_past = rxo_traffic && rxo_is_nop && (rxo_res_offset > WINDOW) && !rxo_behind;
  assign rxo_past = rxo_past_flit || rxo_nop_past;

  // Slot bits set and cleared in this cycle
  assign rxo_accept_bit = rxo_accept ? one_hot(rxo_claim_head) : {RX_FLITS{1'b0}};
  assign rxo_claim_bit = rxo_gate_ok ? one_hot(rxo_gate_slot) : {RX_FLITS{1'b0}};
  assign rxo_release_bit = rxo_claim_pop ? one_hot(rxo_claim_head) : {RX_FLITS{1'b0}};

  always @* begin
    rxo_h_next = rxo_h_q;
    if ((rxo_accept && !rxo_below_h) || rxo_ahead) rxo_h_next = rxo_res_seq + 1'b1;
    else if (rxo_nop_grow) rxo_h_next = rxo_res_seq;
    else if (rxo_past) rxo_h_next = rxo_d_q + WINDOW;
  end

  // A bad flit asks for H once while no hole is open
  assign rxo_h_ask = rxo_bad && rxo_link_up_q && !rxo_any_hole && rxo_room &&
      !rxo_requested_q[rxo_h_slot];

  // Delivery
  assign rxo_deliver_start = rxo_valid_q[rxo_d_slot] && !rxo_busy_q;
  assign rxo_deliver_bit = rxo_deliver_start ? one_hot(rxo_d_slot) : {RX_FLITS{1'b0}};
  assign rxo_rd_en = rxo_deliver_start || rxo_busy_q;

  generate
    if (ROWS_PER_FLIT > 1) begin : g_rows
      assign rxo_rd_row = rxo_busy_q ? {rxo_out_slot_q, rxo_row_q} : {rxo_d_slot, {ROWSEL_W{1'b0}}};
    end else begin : g_row
      wire unused_row;
      assign unused_row = ^{rxo_out_slot_q, rxo_row_q};
      assign rxo_rd_row = {{(RX_ROW_W - RX_W) {1'b0}}, rxo_d_slot};
    end
  endgenerate

  acf_ram_1r1w #(
      .WIDTH (OUT_W),
      .DEPTH (RX_ROWS),
      .ADDR_W(RX_ROW_W)
  ) u_buffer (
      .clk(clk),
      .wr_en(rxc_wr_valid),
      .wr_addr(rxc_wr_row),
      .wr_data(rxc_wr_data),
      .rd_en(rxo_rd_en),
      .rd_addr(rxo_rd_row),
      .rd_data(rxo_rd_data)
  );

  // Requests taken into a header
  assign rxo_take = sch_req_taken && rxo_req_valid_q;
  assign rxo_take_gbn = rxo_take && (rxo_req_kind_q == REQ_GO_BACK);
  assign rxo_take_sel = rxo_take && (rxo_req_kind_q == REQ_SELECTIVE);
  assign rxo_take_h = rxo_take_sel && rxo_req_h_q;
  assign rxo_take_offset = rxo_req_seq_q - rxo_d_q;
  assign rxo_req_slot = rxo_req_seq_q[RX_W-1:0];
  assign rxo_take_in = (rxo_take_offset <= rxo_span) && (rxo_take_offset < WINDOW);

  // Go-back-N covers every open hole, or H when none is open
  assign rxo_h_bit = (!rxo_any_hole && rxo_room) ? one_hot(rxo_h_slot) : {RX_FLITS{1'b0}};
  assign rxo_take_bit = (rxo_take_sel && rxo_take_in) ? one_hot(rxo_req_slot) : {RX_FLITS{1'b0}};
  assign rxo_mark = rxo_take_gbn ? (rxo_hole | rxo_h_bit) : rxo_take_bit;
  assign rxo_requested_next = ((rxo_expire ? {RX_FLITS{1'b0}} : rxo_requested_q) | rxo_mark) &
      ~rxo_deliver_bit;

  // Re-request timer
  assign rxo_timer_run = rxo_any_hole || !rxo_gbn_armed_q;
  assign rxo_timer_last = (cfg_req_timeout == {TIMER_W{1'b0}}) ||
      (rxo_timer_q >= cfg_req_timeout - 1'b1);
  assign rxo_ack_moved = rxo_ack_q != rxo_ack_prev_q;
  assign rxo_expire = rxo_timer_run && !rxo_ack_moved && rxo_timer_last;

  // Window state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_d_q <= {SEQ_W{1'b0}};
      rxo_h_q <= {SEQ_W{1'b0}};
      rxo_valid_q <= {RX_FLITS{1'b0}};
      rxo_claimed_q <= {RX_FLITS{1'b0}};
      rxo_requested_q <= {RX_FLITS{1'b0}};
      rxo_init_seen_q <= 1'b0;
      rxo_link_up_q <= 1'b0;
    end else begin
      rxo_d_q <= rxo_d_q + {{(SEQ_W - 1) {1'b0}}, rxo_deliver_start};
      rxo_h_q <= rxo_h_next;
      rxo_valid_q <= (rxo_valid_q | rxo_accept_bit) & ~rxo_deliver_bit;
      rxo_claimed_q <= (rxo_claimed_q | rxo_claim_bit) & ~rxo_release_bit;
      rxo_requested_q <= rxo_requested_next;
      if (rxo_first_init) rxo_init_seen_q <= 1'b1;
      if (rxo_up_now) rxo_link_up_q <= 1'b1;
    end
  end

  // Request state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_h_due_q <= 1'b0;
      rxo_gbn_due_q <= 1'b0;
      rxo_gbn_armed_q <= 1'b1;
      rxo_timer_q <= {TIMER_W{1'b0}};
    end else begin
      if (rxo_h_ask) rxo_h_due_q <= 1'b1;
      else if (rxo_take_h || rxo_take_gbn || (rxo_h_next != rxo_h_q)) rxo_h_due_q <= 1'b0;

      if (rxo_take_gbn) begin
        rxo_gbn_due_q   <= 1'b0;
        rxo_gbn_armed_q <= 1'b0;
      end else if (rxo_past && rxo_gbn_armed_q) begin
        rxo_gbn_due_q   <= 1'b1;
        rxo_gbn_armed_q <= 1'b0;
      end else if (rxo_expire) begin
        rxo_gbn_armed_q <= 1'b1;
      end

      if (rxo_expire || rxo_ack_moved || !rxo_timer_run) rxo_timer_q <= {TIMER_W{1'b0}};
      else rxo_timer_q <= rxo_timer_q + 1'b1;
    end
  end

  // Request picker, first stage: holes and unrequested holes rotated to D
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_hole_s1 <= {RX_FLITS{1'b0}};
      rxo_pick_s1 <= {RX_FLITS{1'b0}};
      rxo_d_s1 <= {SEQ_W{1'b0}};
      rxo_h_s1 <= {SEQ_W{1'b0}};
    end else begin
      rxo_hole_s1 <= rotate(rxo_hole, rxo_d_slot);
      rxo_pick_s1 <= rotate(rxo_hole & ~rxo_requested_next, rxo_d_slot);
      rxo_d_s1 <= rxo_d_q;
      rxo_h_s1 <= rxo_h_q;
    end
  end

  // Second stage: first hole, ack and the request to show
  assign {rxo_hole_found, rxo_hole_index} = first_set(rxo_hole_s1);
  assign {rxo_pick_found, rxo_pick_index} = first_set(rxo_pick_s1);
  assign rxo_first_missing = rxo_hole_found ?
      rxo_d_s1 + {{(SEQ_W - RX_W) {1'b0}}, rxo_hole_index} : rxo_h_s1;
  assign rxo_ack_next = rxo_first_missing - 1'b1;
  assign rxo_pick_seq = rxo_d_s1 + {{(SEQ_W - RX_W) {1'b0}}, rxo_pick_index};

  always @* begin
    rxo_req_valid_next = 1'b1;
    rxo_req_kind_next = REQ_SELECTIVE;
    rxo_req_h_next = 1'b0;
    rxo_req_seq_next = rxo_pick_seq;
    if (rxo_gbn_due_q) begin
      rxo_req_kind_next = REQ_GO_BACK;
      rxo_req_seq_next  = rxo_first_missing;
    end else if (cfg_sel_en && rxo_h_due_q) begin
      rxo_req_h_next   = 1'b1;
      rxo_req_seq_next = rxo_h_s1;
    end else if (cfg_sel_en && rxo_pick_found) begin
      rxo_req_seq_next = rxo_pick_seq;
    end else if (!cfg_sel_en && rxo_gbn_armed_q && (rxo_h_due_q || rxo_pick_found)) begin
      rxo_req_kind_next = REQ_GO_BACK;
      rxo_req_seq_next  = rxo_first_missing;
    end else begin
      rxo_req_valid_next = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_ack_q <= {SEQ_W{1'b1}};
      rxo_ack_prev_q <= {SEQ_W{1'b1}};
      rxo_req_valid_q <= 1'b0;
      rxo_req_kind_q <= REQ_SELECTIVE;
      rxo_req_h_q <= 1'b0;
      rxo_req_seq_q <= {SEQ_W{1'b0}};
    end else begin
      rxo_ack_q <= rxo_ack_next;
      rxo_ack_prev_q <= rxo_ack_q;
      rxo_req_valid_q <= rxo_req_valid_next;
      rxo_req_kind_q <= rxo_req_kind_next;
      rxo_req_h_q <= rxo_req_h_next;
      rxo_req_seq_q <= rxo_req_seq_next;
    end
  end

  // Delivery engine and output registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_busy_q <= 1'b0;
      rxo_row_q <= {ROWSEL_W{1'b0}};
      rxo_out_slot_q <= {RX_W{1'b0}};
      rxo_out_valid_s1 <= 1'b0;
      rxo_out_sof_s1 <= 1'b0;
      rxo_out_valid_q <= 1'b0;
      rxo_out_sof_q <= 1'b0;
      rxo_out_data_q <= {OUT_W{1'b0}};
    end else begin
      if (rxo_deliver_start && (ROWS_PER_FLIT > 1)) begin
        rxo_busy_q <= 1'b1;
        rxo_row_q <= {{(ROWSEL_W - 1) {1'b0}}, 1'b1};
        rxo_out_slot_q <= rxo_d_slot;
      end else if (rxo_busy_q) begin
        rxo_row_q <= rxo_row_q + 1'b1;
        if (rxo_row_q == LAST_ROW) rxo_busy_q <= 1'b0;
      end
      rxo_out_valid_s1 <= rxo_rd_en;
      rxo_out_sof_s1 <= rxo_deliver_start;
      rxo_out_valid_q <= rxo_out_valid_s1;
      rxo_out_sof_q <= rxo_out_sof_s1;
      if (rxo_out_valid_s1) rxo_out_data_q <= rxo_rd_data;
    end
  end

  // Peer header and counter events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_peer_ack_valid_q <= 1'b0;
      rxo_peer_ack_q <= {SEQ_W{1'b0}};
      rxo_peer_req_valid_q <= 1'b0;
      rxo_peer_req_kind_q <= 1'b0;
      rxo_peer_req_seq_q <= {SEQ_W{1'b0}};
      rxo_ev_bad_q <= 1'b0;
      rxo_ev_dup_q <= 1'b0;
      rxo_ev_ignored_q <= 1'b0;
      rxo_ev_past_q <= 1'b0;
      rxo_ev_peer_restart_q <= 1'b0;
      rxo_ev_no_init_q <= 1'b0;
    end else begin
      rxo_peer_ack_valid_q <= rxo_traffic;
      rxo_peer_req_valid_q <= rxo_traffic && rxc_res[RES_REQ_VALID];
      if (rxo_traffic) begin
        rxo_peer_ack_q <= rxc_res[RES_ACK+:SEQ_W];
        rxo_peer_req_kind_q <= rxc_res[RES_REQ_KIND];
        rxo_peer_req_seq_q <= rxc_res[RES_REQ_SEQ+:SEQ_W];
      end
      rxo_ev_bad_q <= rxo_bad;
      rxo_ev_dup_q <= rxo_dup;
      rxo_ev_ignored_q <= rxo_ignored;
      rxo_ev_past_q <= rxo_ahead || rxo_past_flit;
      rxo_ev_peer_restart_q <= rxo_peer_restart;
      rxo_ev_no_init_q <= rxo_no_init;
    end
  end

  assign rx_out_valid = rxo_out_valid_q;
  assign rx_out_sof = rxo_out_sof_q;
  assign rx_out_data = rxo_out_data_q;
  assign rxo_ack = rxo_ack_q;
  assign rxo_req_valid = rxo_req_valid_q;
  assign rxo_req_kind = rxo_req_kind_q;
  assign rxo_req_seq = rxo_req_seq_q;
  assign rxo_link_up = rxo_link_up_q;
  assign rxo_init_seen = rxo_init_seen_q;
  assign rxo_peer_ack_valid = rxo_peer_ack_valid_q;
  assign rxo_peer_ack = rxo_peer_ack_q;
  assign rxo_peer_req_valid = rxo_peer_req_valid_q;
  assign rxo_peer_req_kind = rxo_peer_req_kind_q;
  assign rxo_peer_req_seq = rxo_peer_req_seq_q;
  assign rxo_ev_delivered = rxo_out_sof_q;
  assign rxo_ev_bad = rxo_ev_bad_q;
  assign rxo_ev_dup = rxo_ev_dup_q;
  assign rxo_ev_ignored = rxo_ev_ignored_q;
  assign rxo_ev_past = rxo_ev_past_q;
  assign rxo_ev_peer_restart = rxo_ev_peer_restart_q;
  assign rxo_ev_no_init = rxo_ev_no_init_q;

endmodule
