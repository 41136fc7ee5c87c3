// Transmit half of the lane block. A free-running beat counter puts a marker
// on every lane each AM_PERIOD beats, and between markers each physical lane
// sends what its label names: a data symbol, the framing symbol or its PRBS.
// The requested mode and repair set are sampled three cycles before a
// marker's beat 0 reaches the line and take effect with that marker, whose
// label beats already carry the new labels. A taken beat reaches phy_tx_data
// two cycles later.
module acf_lane_tx #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    tx_in_valid,
    tx_in_ready,
    tx_in_soc,
    tx_in_data,
    reg_tx_active,
    reg_repair,
    tx_pending,
    tx_mode,
    phy_tx_data
);

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;

  // Transmit input
  input wire tx_in_valid;
  output wire tx_in_ready;
  input wire tx_in_soc;
  input wire [BEAT_W-1:0] tx_in_data;

  // Registers
  input wire reg_tx_active;
  input wire [REPAIR_W-1:0] reg_repair;
  output wire tx_pending;
  output wire tx_mode;

  // PHY transmit
  output wire [PHY_W-1:0] phy_tx_data;

  // Source select of a physical lane: its label is its own index minus this
  localparam integer SEL_W = acf_lane_clog2(SPARE_LANES + 1);

  // Beat counter values. The counter holds the position of the beat being
  // formed, which is on phy_tx_data in the next cycle. Its reset value puts
  // marker beat 0 on the line in the fourth cycle after reset.
  localparam integer BEAT_RESET_VALUE = AM_PERIOD - 3;
  localparam integer BEAT_SAMPLE_VALUE = AM_PERIOD - 2;
  localparam [PERIOD_W-1:0] BEAT_RESET = BEAT_RESET_VALUE[PERIOD_W-1:0];
  localparam [PERIOD_W-1:0] BEAT_SAMPLE = BEAT_SAMPLE_VALUE[PERIOD_W-1:0];
  localparam [PERIOD_W-1:0] BEAT_SYNC_LOW = 0;
  localparam [PERIOD_W-1:0] BEAT_SYNC_HIGH = 1;
  localparam [PERIOD_W-1:0] BEAT_LABEL_LOW = 2;
  localparam [PERIOD_W-1:0] BEAT_LABEL_HIGH = 3;
  localparam [PERIOD_W-1:0] BEAT_FIRST_DATA = MARKER_BEATS[PERIOD_W-1:0];
  localparam [PERIOD_W-1:0] BEAT_TAKE_AHEAD = 2;

  localparam [LABEL_W-1:0] FRAMING = FRAMING_LABEL[LABEL_W-1:0];
  localparam [LABEL_W-1:0] DATA_END = DATA_LANES[LABEL_W-1:0];
  localparam [LABEL_W-1:0] LOGICAL_END = LOGICAL_LANES[LABEL_W-1:0];
  localparam [LABEL_W-1:0] FIRST_SPARE = FIRST_SPARE_LABEL[LABEL_W-1:0];
  localparam integer PAD_W = SPARE_LANES * LANE_W;

  // Label word: label, its inverse, label again, parity and its inverse
  function [LABEL_WORD_W-1:0] label_word;
    input [LABEL_W-1:0] label;
    begin
      label_word = {~(^label), ^label, label, ~label, label};
    end
  endfunction

  function [PRBS_W-1:0] prbs_seed;
    input [LABEL_W-1:0] label;
    begin
      prbs_seed = {1'b1, label, PRBS_SEED_LOW};
    end
  endfunction

  // Ten steps of x^23 + x^18 + 1, first bit made in bit 0 of the word
  function [PRBS_W+LANE_W-1:0] prbs_advance;
    input [PRBS_W-1:0] state;
    reg [PRBS_W-1:0] next;
    reg [LANE_W-1:0] word;
    integer step;
    begin
      next = state;
      for (step = 0; step < LANE_W; step = step + 1) begin
        word[step] = next[PRBS_W-1] ^ next[PRBS_TAP-1];
        next = {next[PRBS_W-2:0], word[step]};
      end
      prbs_advance = {next, word};
    end
  endfunction

  reg [PERIOD_W-1:0] tx_beat_q;
  reg tx_ready_q;
  reg tx_s1_valid_q;
  reg tx_s1_soc_q;
  reg [BEAT_W-1:0] tx_s1_data_q;
  reg tx_next_active_q;
  reg [REPAIR_W-1:0] tx_next_repair_q;
  reg tx_mode_q;
  reg [REPAIR_W-1:0] tx_repair_q;
  reg [PHYS_LANES*LABEL_W-1:0] tx_label_q;
  reg [PHYS_LANES*SEL_W-1:0] tx_sel_q;
  reg [PHY_W-1:0] tx_phy_q;

  wire tx_take = tx_in_valid && tx_ready_q;
  wire [PERIOD_W-1:0] tx_take_beat = tx_beat_q + BEAT_TAKE_AHEAD;
  wire tx_marker = tx_beat_q < BEAT_FIRST_DATA;
  wire tx_apply = tx_beat_q == BEAT_SYNC_LOW;
  wire tx_seed = tx_beat_q == BEAT_LABEL_HIGH;
  wire tx_data_beat = tx_mode_q && tx_s1_valid_q;

  // Beat counter, ready and the request sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beat_q <= BEAT_RESET;
      tx_ready_q <= 1'b0;
      tx_next_active_q <= 1'b0;
      tx_next_repair_q <= {REPAIR_W{1'b0}};
    end else begin
      tx_beat_q  <= tx_beat_q + 1'b1;
      tx_ready_q <= tx_mode_q && (tx_take_beat >= BEAT_FIRST_DATA);
      if (tx_beat_q == BEAT_SAMPLE) begin
        tx_next_active_q <= reg_tx_active;
        tx_next_repair_q <= reg_repair;
      end
    end
  end

  // Intake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_s1_valid_q <= 1'b0;
    else tx_s1_valid_q <= tx_take;
  end

  always @(posedge clk) begin
    if (tx_take) begin
      tx_s1_soc_q  <= tx_in_soc;
      tx_s1_data_q <= tx_in_data;
    end
  end

  // Framing symbol of the beat being formed
  reg [LANE_W-1:0] tx_symbol;

  always @(*) begin
    if (!tx_mode_q) tx_symbol = SYM_TRAIN;
    else if (!tx_s1_valid_q) tx_symbol = SYM_IDLE;
    else if (tx_s1_soc_q) tx_symbol = SYM_DATA_SOC;
    else tx_symbol = SYM_DATA;
  end

  // Symbols padded so that every lane's three candidates exist
  wire [(PHYS_LANES+SPARE_LANES)*LANE_W-1:0] tx_candidates = {
    {(PHYS_LANES - DATA_LANES) * LANE_W{1'b0}}, tx_s1_data_q, {PAD_W{1'b0}}
  };

  wire [PHYS_LANES*LABEL_W-1:0] tx_next_label;
  wire [PHYS_LANES*SEL_W-1:0] tx_next_sel;
  wire [PHY_W-1:0] tx_word;

  genvar lane;
  generate
    for (lane = 0; lane < PHYS_LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_IDX_W-1:0] OWN_INDEX = lane;
      localparam [LABEL_W-1:0] OWN_LABEL = lane;

      reg [SEL_W-1:0] fail_below;
      reg failed;
      reg [LABEL_W-1:0] next_label;
      wire [LABEL_W-1:0] label_q = tx_label_q[lane*LABEL_W+:LABEL_W];
      wire [SEL_W-1:0] sel_q = tx_sel_q[lane*SEL_W+:SEL_W];
      reg [PRBS_W-1:0] prbs_q;
      reg [LANE_W-1:0] data;
      reg [LANE_W-1:0] word;
      wire [LABEL_W-1:0] below = {{(LABEL_W - SEL_W) {1'b0}}, fail_below};
      wire [LABEL_WORD_W-1:0] marker_label = label_word(label_q);
      wire [PRBS_W+LANE_W-1:0] prbs_step = prbs_advance(prbs_q);
      integer field;
      integer source;

      // Map of the sampled repair set. The lanes that are not failed carry
      // the logical lanes in order and every other lane a spare label in
      // physical order, so a lane with k failed lanes below it carries
      // logical lane p - k, or spare number max(k, p - LOGICAL_LANES).
      always @(*) begin
        fail_below = {SEL_W{1'b0}};
        failed = 1'b0;
        for (field = 0; field < SPARE_LANES; field = field + 1) begin
          if (tx_next_repair_q[field*REPAIR_FIELD_W+LANE_IDX_W]) begin
            if (lane > 0 && tx_next_repair_q[field*REPAIR_FIELD_W+:LANE_IDX_W] < OWN_INDEX)
              fail_below = fail_below + 1'b1;
            if (tx_next_repair_q[field*REPAIR_FIELD_W+:LANE_IDX_W] == OWN_INDEX) failed = 1'b1;
          end
        end

        if (OWN_LABEL >= LOGICAL_END + below) next_label = FIRST_SPARE + OWN_LABEL - LOGICAL_END;
        else if (failed) next_label = FIRST_SPARE + below;
        else next_label = OWN_LABEL - below;
      end

      assign tx_next_label[lane*LABEL_W+:LABEL_W] = next_label;
      assign tx_next_sel[lane*SEL_W+:SEL_W] = fail_below;

      // Seeded from the new label in marker beat 3, advanced in every other
      // beat
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) prbs_q <= prbs_seed(OWN_LABEL);
        else if (tx_seed) prbs_q <= prbs_seed(label_q);
        else if (!tx_marker) prbs_q <= prbs_step[LANE_W+:PRBS_W];
      end

      // Symbol of logical lane p - sel
      always @(*) begin
        data = {LANE_W{1'b0}};
        for (source = 0; source <= SPARE_LANES; source = source + 1) begin
          if (sel_q == source[SEL_W-1:0])
            data = tx_candidates[(lane-source+SPARE_LANES)*LANE_W+:LANE_W];
        end
      end

      always @(*) begin
        case (tx_beat_q)
          BEAT_SYNC_LOW:   word = SYNC_WORD[LANE_W-1:0];
          BEAT_SYNC_HIGH:  word = SYNC_WORD[SYNC_W-1:LANE_W];
          BEAT_LABEL_LOW:  word = marker_label[LANE_W-1:0];
          BEAT_LABEL_HIGH: word = marker_label[LABEL_WORD_W-1:LANE_W];
          default: begin
            if (label_q == FRAMING) word = tx_symbol;
            else if (label_q < DATA_END && tx_data_beat) word = data;
            else word = prbs_step[LANE_W-1:0];
          end
        endcase
      end

      assign tx_word[lane*LANE_W+:LANE_W] = word;
    end
  endgenerate

  // Mode and map in force, from the marker whose beat 0 is being formed
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_mode_q <= 1'b0;
      tx_repair_q <= {REPAIR_W{1'b0}};
      tx_sel_q <= {PHYS_LANES * SEL_W{1'b0}};
      for (index = 0; index < PHYS_LANES; index = index + 1) begin
        tx_label_q[index*LABEL_W+:LABEL_W] <= index[LABEL_W-1:0];
      end
    end else if (tx_apply) begin
      tx_mode_q <= tx_next_active_q;
      tx_repair_q <= tx_next_repair_q;
      tx_label_q <= tx_next_label;
      tx_sel_q <= tx_next_sel;
    end
  end

  // Line register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_phy_q <= {PHY_W{1'b0}};
    else tx_phy_q <= tx_word;
  end

  assign tx_in_ready = tx_ready_q;
  assign tx_pending = (reg_tx_active != tx_mode_q) || (reg_repair != tx_repair_q) ||
      (tx_next_active_q != tx_mode_q) || (tx_next_repair_q != tx_repair_q);
  assign tx_mode = tx_mode_q;
  assign phy_tx_data = tx_phy_q;

endmodule
