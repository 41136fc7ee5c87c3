// Receive statistics and configuration, in the PHY receive clock.
// The configuration record and read requests arrive from the registers as
// toggles, and a read's value is captured into a holding register and
// returned with the request's tag. Events pass a staging register before the
// counters, so a counter lags its event by two cycles. Each sticky cause
// leaves as a toggle, and events that come while one is unacknowledged merge
// into the next.
module acf_lane_rx_stat #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    reg_cfg_req,
    reg_cfg_data,
    rxs_cfg_ack,
    reg_rd_req,
    reg_rd_tag,
    rxs_rd_ack,
    rxs_rd_tag,
    rxs_rd_data,
    rxs_cause_req,
    reg_cause_ack,
    rxs_aligned,
    rxs_framing_up,
    rxs_cfg_valid,
    rxs_sync_tol,
    rxs_loss_markers,
    rxs_erase,
    rxs_restart,
    aln_locked,
    aln_label,
    aln_offset,
    aln_prbs_errs,
    aln_bad_marker,
    aln_loss,
    dsk_aligned,
    dsk_out_of_range,
    dsk_delay,
    dsk_t_valid,
    dsk_lane_lost,
    dsk_skew_error,
    rmp_beat,
    rmp_erased,
    rmp_undecodable,
    rmp_no_framing,
    rmp_overflow,
    rmp_conflict,
    rmp_framing_lost,
    rmp_framing_source,
    rmp_framing_up
);

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;

  // Handshakes with the registers
  input wire reg_cfg_req;
  input wire [CFG_W-1:0] reg_cfg_data;
  output wire rxs_cfg_ack;
  input wire reg_rd_req;
  input wire [RD_TAG_W-1:0] reg_rd_tag;
  output wire rxs_rd_ack;
  output wire [RD_TAG_W-1:0] rxs_rd_tag;
  output wire [RD_DATA_W-1:0] rxs_rd_data;
  output wire [PHY_CAUSES-1:0] rxs_cause_req;
  input wire [PHY_CAUSES-1:0] reg_cause_ack;
  output wire rxs_aligned;
  output wire rxs_framing_up;

  // Configuration in force
  output wire rxs_cfg_valid;
  output wire [TOL_W-1:0] rxs_sync_tol;
  output wire [LOSS_W-1:0] rxs_loss_markers;
  output wire [DATA_LANES-1:0] rxs_erase;
  output wire rxs_restart;

  // Per-lane alignment
  input wire [PHYS_LANES-1:0] aln_locked;
  input wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  input wire [PHYS_LANES*OFFSET_W-1:0] aln_offset;
  input wire [PHYS_LANES*PRBS_ERR_W-1:0] aln_prbs_errs;
  input wire [PHYS_LANES-1:0] aln_bad_marker;
  input wire [PHYS_LANES-1:0] aln_loss;

  // Deskew
  input wire [PHYS_LANES-1:0] dsk_aligned;
  input wire [PHYS_LANES-1:0] dsk_out_of_range;
  input wire [PHYS_LANES*DELAY_W-1:0] dsk_delay;
  input wire dsk_t_valid;
  input wire dsk_lane_lost;
  input wire dsk_skew_error;

  // Remap
  input wire rmp_beat;
  input wire [ERASED_W-1:0] rmp_erased;
  input wire rmp_undecodable;
  input wire rmp_no_framing;
  input wire rmp_overflow;
  input wire rmp_conflict;
  input wire rmp_framing_lost;
  input wire rmp_framing_source;
  input wire rmp_framing_up;

  localparam integer STATE_W = LS_DELAY_LO + DELAY_W;
  localparam [LANE_CNT_W-1:0] LANE_CNT_ONE = {{(LANE_CNT_W - 1) {1'b0}}, 1'b1};
  localparam [LANE_CNT_W-1:0] LANE_CNT_MAX = {LANE_CNT_W{1'b1}};
  localparam [RX_CNT_W-1:0] RX_CNT_ONE = {{(RX_CNT_W - 1) {1'b0}}, 1'b1};
  localparam integer RX_ITEMS = 5;
  localparam integer RX_BEATS = 0;
  localparam integer RX_ERASED = 1;
  localparam integer RX_UNDECODABLE = 2;
  localparam integer RX_NO_FRAMING = 3;
  localparam integer RX_OVERFLOWS = 4;

  // Configuration receive
  wire rxs_cfg_req_sync;
  reg rxs_cfg_ack_q;
  reg rxs_cfg_valid_q;
  reg [TOL_W-1:0] rxs_sync_tol_q;
  reg [LOSS_W-1:0] rxs_loss_markers_q;
  reg [DATA_LANES-1:0] rxs_erase_q;
  reg rxs_restart_q;
  reg rxs_clear_q;

  acf_sync_bit u_cfg_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(reg_cfg_req),
      .q(rxs_cfg_req_sync)
  );

  // The record is held from the request toggle until the acknowledge returns
  // to the registers, so it is taken here without a synchronizer.
  wire rxs_cfg_take = rxs_cfg_req_sync != rxs_cfg_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_cfg_ack_q      <= 1'b0;
      rxs_cfg_valid_q    <= 1'b0;
      rxs_sync_tol_q     <= SYNC_TOLERANCE_RESET;
      rxs_loss_markers_q <= LOSS_MARKERS_RESET;
      rxs_erase_q        <= {DATA_LANES{1'b0}};
      rxs_restart_q      <= 1'b0;
      rxs_clear_q        <= 1'b0;
    end else begin
      rxs_restart_q <= rxs_cfg_take & reg_cfg_data[CFG_RESTART];
      rxs_clear_q   <= rxs_cfg_take & reg_cfg_data[CFG_CLEAR];
      if (rxs_cfg_take) begin
        rxs_cfg_ack_q      <= rxs_cfg_req_sync;
        rxs_cfg_valid_q    <= 1'b1;
        rxs_sync_tol_q     <= reg_cfg_data[CFG_TOL_LO+:TOL_W];
        rxs_loss_markers_q <= reg_cfg_data[CFG_LOSS_LO+:LOSS_W];
        rxs_erase_q        <= reg_cfg_data[CFG_ERASE_LO+:DATA_LANES];
      end
    end
  end

  assign rxs_cfg_ack      = rxs_cfg_ack_q;
  assign rxs_cfg_valid    = rxs_cfg_valid_q;
  assign rxs_sync_tol     = rxs_sync_tol_q;
  assign rxs_loss_markers = rxs_loss_markers_q;
  assign rxs_erase        = rxs_erase_q;
  assign rxs_restart      = rxs_restart_q;

  // Event staging
  reg [PHYS_LANES*PRBS_ERR_W-1:0] rxs_prbs_errs_q;
  reg [PHYS_LANES-1:0] rxs_bad_marker_q;
  reg [PHYS_LANES-1:0] rxs_loss_q;
  reg rxs_beat_q;
  reg [ERASED_W-1:0] rxs_erased_q;
  reg rxs_undecodable_q;
  reg rxs_no_framing_q;
  reg rxs_overflow_q;

  // Events staged in the cycle of a clear are dropped with the counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_prbs_errs_q   <= {PHYS_LANES * PRBS_ERR_W{1'b0}};
      rxs_bad_marker_q  <= {PHYS_LANES{1'b0}};
      rxs_loss_q        <= {PHYS_LANES{1'b0}};
      rxs_beat_q        <= 1'b0;
      rxs_erased_q      <= {ERASED_W{1'b0}};
      rxs_undecodable_q <= 1'b0;
      rxs_no_framing_q  <= 1'b0;
      rxs_overflow_q    <= 1'b0;
    end else if (rxs_clear_q) begin
      rxs_prbs_errs_q   <= {PHYS_LANES * PRBS_ERR_W{1'b0}};
      rxs_bad_marker_q  <= {PHYS_LANES{1'b0}};
      rxs_loss_q        <= {PHYS_LANES{1'b0}};
      rxs_beat_q        <= 1'b0;
      rxs_erased_q      <= {ERASED_W{1'b0}};
      rxs_undecodable_q <= 1'b0;
      rxs_no_framing_q  <= 1'b0;
      rxs_overflow_q    <= 1'b0;
    end else begin
      rxs_prbs_errs_q   <= aln_prbs_errs;
      rxs_bad_marker_q  <= aln_bad_marker;
      rxs_loss_q        <= aln_loss;
      rxs_beat_q        <= rmp_beat;
      rxs_erased_q      <= rmp_beat ? rmp_erased : {ERASED_W{1'b0}};
      rxs_undecodable_q <= rmp_undecodable;
      rxs_no_framing_q  <= rmp_no_framing;
      rxs_overflow_q    <= rmp_overflow;
    end
  end

  // Per-lane counters, saturating
  wire [PHYS_LANES*LANE_CNT_W-1:0] rxs_prbs_cnt;
  wire [PHYS_LANES*LANE_CNT_W-1:0] rxs_bad_marker_cnt;
  wire [PHYS_LANES*LANE_CNT_W-1:0] rxs_loss_cnt;
  wire [PHYS_LANES*STATE_W-1:0] rxs_lane_state;

  genvar lane;
  generate
    for (lane = 0; lane < PHYS_LANES; lane = lane + 1) begin : g_lane
      reg [LANE_CNT_W-1:0] rxs_prbs_cnt_q;
      reg [LANE_CNT_W-1:0] rxs_bad_marker_cnt_q;
      reg [LANE_CNT_W-1:0] rxs_loss_cnt_q;

      wire [LANE_CNT_W:0] rxs_prbs_sum = {1'b0, rxs_prbs_cnt_q} +
          {{(LANE_CNT_W + 1 - PRBS_ERR_W) {1'b0}}, rxs_prbs_errs_q[lane*PRBS_ERR_W+:PRBS_ERR_W]};
      wire rxs_bad_marker_inc = rxs_bad_marker_q[lane] && (rxs_bad_marker_cnt_q != LANE_CNT_MAX);
      wire rxs_loss_inc = rxs_loss_q[lane] && (rxs_loss_cnt_q != LANE_CNT_MAX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_prbs_cnt_q       <= {LANE_CNT_W{1'b0}};
          rxs_bad_marker_cnt_q <= {LANE_CNT_W{1'b0}};
          rxs_loss_cnt_q       <= {LANE_CNT_W{1'b0}};
        end else if (rxs_clear_q) begin
          rxs_prbs_cnt_q       <= {LANE_CNT_W{1'b0}};
          rxs_bad_marker_cnt_q <= {LANE_CNT_W{1'b0}};
          rxs_loss_cnt_q       <= {LANE_CNT_W{1'b0}};
        end else begin
          rxs_prbs_cnt_q <= rxs_prbs_sum[LANE_CNT_W] ? LANE_CNT_MAX : rxs_prbs_sum[LANE_CNT_W-1:0];
          if (rxs_bad_marker_inc) rxs_bad_marker_cnt_q <= rxs_bad_marker_cnt_q + LANE_CNT_ONE;
          if (rxs_loss_inc) rxs_loss_cnt_q <= rxs_loss_cnt_q + LANE_CNT_ONE;
        end
      end

      assign rxs_prbs_cnt[lane*LANE_CNT_W+:LANE_CNT_W] = rxs_prbs_cnt_q;
      assign rxs_bad_marker_cnt[lane*LANE_CNT_W+:LANE_CNT_W] = rxs_bad_marker_cnt_q;
      assign rxs_loss_cnt[lane*LANE_CNT_W+:LANE_CNT_W] = rxs_loss_cnt_q;

      // LANE_STATE word
      wire [STATE_W-1:0] rxs_state_word;
      assign rxs_state_word[LS_LOCKED] = aln_locked[lane];
      assign rxs_state_word[LS_ALIGNED] = dsk_aligned[lane];
      assign rxs_state_word[LS_OUT_OF_RANGE] = dsk_out_of_range[lane];
      assign rxs_state_word[LS_LABEL_LO-1:LS_OUT_OF_RANGE+1] = {(LS_LABEL_LO - LS_OUT_OF_RANGE - 1) {1'b0}};
      assign rxs_state_word[LS_LABEL_LO+:LABEL_W] = aln_label[lane*LABEL_W+:LABEL_W];
      assign rxs_state_word[LS_OFFSET_LO-1:LS_LABEL_LO+LABEL_W] = {(LS_OFFSET_LO - LS_LABEL_LO - LABEL_W) {1'b0}};
      assign rxs_state_word[LS_OFFSET_LO+:OFFSET_W] = aln_offset[lane*OFFSET_W+:OFFSET_W];
      assign rxs_state_word[LS_DELAY_LO-1:LS_OFFSET_LO+OFFSET_W] = {(LS_DELAY_LO - LS_OFFSET_LO - OFFSET_W) {1'b0}};
      assign rxs_state_word[LS_DELAY_LO+:DELAY_W] = dsk_delay[lane*DELAY_W+:DELAY_W];
      assign rxs_lane_state[lane*STATE_W+:STATE_W] = rxs_state_word;
    end
  endgenerate

  // Receive counters, wrapping
  reg [RX_ITEMS*RX_CNT_W-1:0] rxs_rx_cnt_q;
  wire [RX_CNT_W-1:0] rxs_beats_cnt = rxs_rx_cnt_q[RX_BEATS*RX_CNT_W+:RX_CNT_W];
  wire [RX_CNT_W-1:0] rxs_erased_cnt = rxs_rx_cnt_q[RX_ERASED*RX_CNT_W+:RX_CNT_W];
  wire [RX_CNT_W-1:0] rxs_undecodable_cnt = rxs_rx_cnt_q[RX_UNDECODABLE*RX_CNT_W+:RX_CNT_W];
  wire [RX_CNT_W-1:0] rxs_no_framing_cnt = rxs_rx_cnt_q[RX_NO_FRAMING*RX_CNT_W+:RX_CNT_W];
  wire [RX_CNT_W-1:0] rxs_overflows_cnt = rxs_rx_cnt_q[RX_OVERFLOWS*RX_CNT_W+:RX_CNT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_rx_cnt_q <= {RX_ITEMS * RX_CNT_W{1'b0}};
    end else if (rxs_clear_q) begin
      rxs_rx_cnt_q <= {RX_ITEMS * RX_CNT_W{1'b0}};
    end else begin
      if (rxs_beat_q) rxs_rx_cnt_q[RX_BEATS*RX_CNT_W+:RX_CNT_W] <= rxs_beats_cnt + RX_CNT_ONE;
      rxs_rx_cnt_q[RX_ERASED*RX_CNT_W+:RX_CNT_W] <= rxs_erased_cnt +
          {{(RX_CNT_W - ERASED_W) {1'b0}}, rxs_erased_q};
      if (rxs_undecodable_q)
        rxs_rx_cnt_q[RX_UNDECODABLE*RX_CNT_W+:RX_CNT_W] <= rxs_undecodable_cnt + RX_CNT_ONE;
      if (rxs_no_framing_q)
        rxs_rx_cnt_q[RX_NO_FRAMING*RX_CNT_W+:RX_CNT_W] <= rxs_no_framing_cnt + RX_CNT_ONE;
      if (rxs_overflow_q)
        rxs_rx_cnt_q[RX_OVERFLOWS*RX_CNT_W+:RX_CNT_W] <= rxs_overflows_cnt + RX_CNT_ONE;
    end
  end

  // Tagged reads. The tag is held from the request toggle until the answer
  // returns, so the first stage picks the selected lane's values straight
  // from it, and the second picks the item and answers.
  wire rxs_rd_req_sync;
  reg rxs_rd_seen_q;
  reg rxs_rd_pick_q;
  reg [STATE_W-1:0] rxs_pick_state_q;
  reg [LANE_CNT_W-1:0] rxs_pick_prbs_q;
  reg [LANE_CNT_W-1:0] rxs_pick_bad_marker_q;
  reg [LANE_CNT_W-1:0] rxs_pick_loss_q;
  reg rxs_rd_ack_q;
  reg [RD_TAG_W-1:0] rxs_rd_tag_q;
  reg [RD_DATA_W-1:0] rxs_rd_data_q;

  acf_sync_bit u_rd_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(reg_rd_req),
      .q(rxs_rd_req_sync)
  );

  wire rxs_rd_start = rxs_rd_req_sync != rxs_rd_seen_q;
  wire [RD_ITEM_W-1:0] rxs_rd_item = reg_rd_tag[RD_TAG_W-1-:RD_ITEM_W];
  wire [LANE_IDX_W-1:0] rxs_rd_lane = reg_rd_tag[1+:LANE_IDX_W];

  reg [STATE_W-1:0] rxs_lane_pick_state;
  reg [LANE_CNT_W-1:0] rxs_lane_pick_prbs;
  reg [LANE_CNT_W-1:0] rxs_lane_pick_bad_marker;
  reg [LANE_CNT_W-1:0] rxs_lane_pick_loss;
  integer pick_lane;

  // A select at or above PHYS_LANES matches no lane and reads zero
  always @(*) begin
    rxs_lane_pick_state = {STATE_W{1'b0}};
    rxs_lane_pick_prbs = {LANE_CNT_W{1'b0}};
    rxs_lane_pick_bad_marker = {LANE_CNT_W{1'b0}};
    rxs_lane_pick_loss = {LANE_CNT_W{1'b0}};
    for (pick_lane = 0; pick_lane < PHYS_LANES; pick_lane = pick_lane + 1) begin
      if (rxs_rd_lane == pick_lane[LANE_IDX_W-1:0]) begin
        rxs_lane_pick_state = rxs_lane_pick_state | rxs_lane_state[pick_lane*STATE_W+:STATE_W];
        rxs_lane_pick_prbs = rxs_lane_pick_prbs | rxs_prbs_cnt[pick_lane*LANE_CNT_W+:LANE_CNT_W];
        rxs_lane_pick_bad_marker = rxs_lane_pick_bad_marker |
            rxs_bad_marker_cnt[pick_lane*LANE_CNT_W+:LANE_CNT_W];
        rxs_lane_pick_loss = rxs_lane_pick_loss | rxs_loss_cnt[pick_lane*LANE_CNT_W+:LANE_CNT_W];
      end
    end
  end

  reg [RD_DATA_W-1:0] rxs_item_pick;

  always @(*) begin
    case (rxs_rd_item)
      RD_LANE_STATE: rxs_item_pick = {{(RD_DATA_W - STATE_W) {1'b0}}, rxs_pick_state_q};
      RD_LANE_PRBS: rxs_item_pick = {{(RD_DATA_W - LANE_CNT_W) {1'b0}}, rxs_pick_prbs_q};
      RD_LANE_BAD_MARKERS:
      rxs_item_pick = {{(RD_DATA_W - LANE_CNT_W) {1'b0}}, rxs_pick_bad_marker_q};
      RD_LANE_LOSSES: rxs_item_pick = {{(RD_DATA_W - LANE_CNT_W) {1'b0}}, rxs_pick_loss_q};
      RD_BEATS: rxs_item_pick = rxs_beats_cnt;
      RD_ERASED: rxs_item_pick = rxs_erased_cnt;
      RD_UNDECODABLE: rxs_item_pick = rxs_undecodable_cnt;
      RD_NO_FRAMING: rxs_item_pick = rxs_no_framing_cnt;
      RD_OVERFLOWS: rxs_item_pick = rxs_overflows_cnt;
      default: rxs_item_pick = {RD_DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_rd_seen_q <= 1'b0;
      rxs_rd_pick_q <= 1'b0;
      rxs_pick_state_q <= {STATE_W{1'b0}};
      rxs_pick_prbs_q <= {LANE_CNT_W{1'b0}};
      rxs_pick_bad_marker_q <= {LANE_CNT_W{1'b0}};
      rxs_pick_loss_q <= {LANE_CNT_W{1'b0}};
      rxs_rd_ack_q <= 1'b0;
      rxs_rd_tag_q <= {RD_TAG_W{1'b0}};
      rxs_rd_data_q <= {RD_DATA_W{1'b0}};
    end else begin
      rxs_rd_pick_q <= rxs_rd_start;
      if (rxs_rd_start) begin
        rxs_rd_seen_q <= rxs_rd_req_sync;
        rxs_pick_state_q <= rxs_lane_pick_state;
        rxs_pick_prbs_q <= rxs_lane_pick_prbs;
        rxs_pick_bad_marker_q <= rxs_lane_pick_bad_marker;
        rxs_pick_loss_q <= rxs_lane_pick_loss;
      end
      if (rxs_rd_pick_q) begin
        rxs_rd_ack_q  <= rxs_rd_seen_q;
        rxs_rd_tag_q  <= reg_rd_tag;
        rxs_rd_data_q <= rxs_item_pick;
      end
    end
  end

  assign rxs_rd_ack  = rxs_rd_ack_q;
  assign rxs_rd_tag  = rxs_rd_tag_q;
  assign rxs_rd_data = rxs_rd_data_q;

  // Sticky causes
  wire [PHY_CAUSES-1:0] rxs_cause_event;
  wire [PHY_CAUSES-1:0] rxs_cause_ack_sync;
  reg  [PHY_CAUSES-1:0] rxs_cause_pending_q;
  reg  [PHY_CAUSES-1:0] rxs_cause_req_q;

  assign rxs_cause_event[CAUSE_LANE_LOST] = dsk_lane_lost;
  assign rxs_cause_event[CAUSE_SKEW] = dsk_skew_error;
  assign rxs_cause_event[CAUSE_CONFLICT] = rmp_conflict;
  assign rxs_cause_event[CAUSE_FRAMING_LOST] = rmp_framing_lost;
  assign rxs_cause_event[CAUSE_OVERFLOW] = rmp_overflow;

  acf_sync_bit #(
      .WIDTH(PHY_CAUSES)
  ) u_cause_ack_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(reg_cause_ack),
      .q(rxs_cause_ack_sync)
  );

  // A cause is sent only when its last toggle has come back
  wire [PHY_CAUSES-1:0] rxs_cause_send = rxs_cause_pending_q & ~(rxs_cause_ack_sync ^ rxs_cause_req_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_cause_pending_q <= {PHY_CAUSES{1'b0}};
      rxs_cause_req_q     <= {PHY_CAUSES{1'b0}};
    end else begin
      rxs_cause_pending_q <= (rxs_cause_pending_q & ~rxs_cause_send) | rxs_cause_event;
      rxs_cause_req_q     <= rxs_cause_req_q ^ rxs_cause_send;
    end
  end

  assign rxs_cause_req = rxs_cause_req_q;

  // Status levels
  reg rxs_aligned_q;
  reg rxs_framing_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_aligned_q    <= 1'b0;
      rxs_framing_up_q <= 1'b0;
    end else begin
      rxs_aligned_q    <= dsk_t_valid & rmp_framing_source;
      rxs_framing_up_q <= rmp_framing_up;
    end
  end

  assign rxs_aligned    = rxs_aligned_q;
  assign rxs_framing_up = rxs_framing_up_q;

endmodule
