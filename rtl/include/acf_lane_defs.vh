// Derived sizes, line code and record layouts of the lane block.
// Included inside every acf_lane_ module after its parameter list, which
// holds DATA_LANES, SPARE_LANES, AM_PERIOD, SKEW_WORDS and FIFO_DEPTH.

function integer acf_lane_clog2;
  input integer value;
  integer rem;
  begin
    rem = value - 1;
    acf_lane_clog2 = 0;
    while (rem > 0) begin
      acf_lane_clog2 = acf_lane_clog2 + 1;
      rem = rem >> 1;
    end
    if (acf_lane_clog2 == 0) acf_lane_clog2 = 1;
  end
endfunction

// Lanes and beats
localparam integer LANE_W = 10;
localparam integer PHYS_LANES = DATA_LANES + 1 + SPARE_LANES;
localparam integer BEAT_W = DATA_LANES * LANE_W;
localparam integer PHY_W = PHYS_LANES * LANE_W;
localparam integer LANE_IDX_W = 6;
localparam integer OFFSET_W = 4;

// Labels: data lanes 0 to DATA_LANES - 1, then the framing lane, then the
// spares in physical order
localparam integer LABEL_W = 6;
localparam integer FRAMING_LABEL = DATA_LANES;
localparam integer FIRST_SPARE_LABEL = DATA_LANES + 1;
localparam integer LOGICAL_LANES = DATA_LANES + 1;

// Marker: two sync beats, then two label beats
localparam integer MARKER_BEATS = 4;
localparam integer PERIOD_W = acf_lane_clog2(AM_PERIOD);
localparam integer SYNC_W = 2 * LANE_W;
localparam [SYNC_W-1:0] SYNC_WORD = 20'h86F89;
localparam integer LABEL_WORD_W = 2 * LANE_W;

// Framing symbols, pairwise distance 6 or more
localparam [LANE_W-1:0] SYM_TRAIN = 10'h1B5;
localparam [LANE_W-1:0] SYM_IDLE = 10'h072;
localparam [LANE_W-1:0] SYM_DATA = 10'h32B;
localparam [LANE_W-1:0] SYM_DATA_SOC = 10'h28C;
localparam integer SYM_CORRECT = 2;

// Per-lane PRBS-23, x^23 + x^18 + 1, seed {1, label, PRBS_SEED_LOW}
localparam integer PRBS_W = 23;
localparam integer PRBS_TAP = 18;
localparam [15:0] PRBS_SEED_LOW = 16'hACF1;

// Receive alignment and deskew
localparam integer DELAY_STAGES = 2 * SKEW_WORDS + 1;
localparam integer DELAY_W = acf_lane_clog2(DELAY_STAGES);
// aln_marker pulses this many cycles after the cycle in which the lane's sync
// beat 0 is in stage 0 of its delay line
localparam integer ALN_MARK_LAG = 3;
// Beats between undecodable framing symbols that stop delivery
localparam integer UNDECODABLE_WINDOW = 8;
// A restart follows this many marker periods without an aligned framing lane
localparam integer FRAMING_WAIT_PERIODS = 4;
// rmp_check_beat follows the beat it describes at the delay line outputs by
// this many cycles
localparam integer RMP_CHECK_LAG = 3;

// Thresholds and their reset values
localparam integer TOL_W = 3;
localparam integer LOSS_W = 3;
localparam [TOL_W-1:0] SYNC_TOLERANCE_RESET = 3'd3;
localparam [LOSS_W-1:0] LOSS_MARKERS_RESET = 3'd2;

// Repair set: per spare j, bits [REPAIR_FIELD_W*j +: REPAIR_FIELD_W] hold the
// failed physical lane and an enable in the top bit
localparam integer REPAIR_FIELD_W = LANE_IDX_W + 1;
localparam integer REPAIR_W = SPARE_LANES * REPAIR_FIELD_W;

// Receive clock-crossing FIFO entry
localparam integer FIFO_DATA_LO = 0;
localparam integer FIFO_ERASE_LO = BEAT_W;
localparam integer FIFO_SOC = BEAT_W + DATA_LANES;
localparam integer FIFO_W = BEAT_W + DATA_LANES + 1;
localparam integer FIFO_PTR_W = acf_lane_clog2(FIFO_DEPTH) + 1;

// Receive configuration record, clk to PHY side
localparam integer CFG_ERASE_LO = 0;
localparam integer CFG_TOL_LO = DATA_LANES;
localparam integer CFG_LOSS_LO = CFG_TOL_LO + TOL_W;
localparam integer CFG_RESTART = CFG_LOSS_LO + LOSS_W;
localparam integer CFG_CLEAR = CFG_RESTART + 1;
localparam integer CFG_W = CFG_CLEAR + 1;

// Tagged reads of the PHY side: select = {item, lane}, tag = {select, sequence}
localparam integer RD_ITEM_W = 4;
localparam integer RD_SEL_W = RD_ITEM_W + LANE_IDX_W;
localparam integer RD_TAG_W = RD_SEL_W + 1;
localparam integer RD_DATA_W = 48;
localparam [RD_ITEM_W-1:0] RD_LANE_STATE = 4'd0;
localparam [RD_ITEM_W-1:0] RD_LANE_PRBS = 4'd1;
localparam [RD_ITEM_W-1:0] RD_LANE_BAD_MARKERS = 4'd2;
localparam [RD_ITEM_W-1:0] RD_LANE_LOSSES = 4'd3;
localparam [RD_ITEM_W-1:0] RD_BEATS = 4'd4;
localparam [RD_ITEM_W-1:0] RD_ERASED = 4'd5;
localparam [RD_ITEM_W-1:0] RD_UNDECODABLE = 4'd6;
localparam [RD_ITEM_W-1:0] RD_NO_FRAMING = 4'd7;
localparam [RD_ITEM_W-1:0] RD_OVERFLOWS = 4'd8;
localparam integer RD_TIMEOUT = 64;

// Per-lane state word (LANE_STATE register)
localparam integer LS_LOCKED = 0;
localparam integer LS_ALIGNED = 1;
localparam integer LS_OUT_OF_RANGE = 2;
localparam integer LS_LABEL_LO = 8;
localparam integer LS_OFFSET_LO = 16;
localparam integer LS_DELAY_LO = 24;

// Counters
localparam integer LANE_CNT_W = 32;
localparam integer RX_CNT_W = 48;
localparam integer PRBS_ERR_W = 4;
localparam integer ERASED_W = acf_lane_clog2(DATA_LANES + 1);

// Sticky causes; the PHY side sends the first PHY_CAUSES of them
localparam integer CAUSE_LANE_LOST = 0;
localparam integer CAUSE_SKEW = 1;
localparam integer CAUSE_CONFLICT = 2;
localparam integer CAUSE_FRAMING_LOST = 3;
localparam integer CAUSE_OVERFLOW = 4;
localparam integer CAUSE_CONFIG = 5;
localparam integer PHY_CAUSES = 5;
localparam integer CAUSES = 6;

localparam [31:0] LANE_ID = 32'hACF2_0001;
