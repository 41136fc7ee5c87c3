// Bit alignment of one physical lane. We compare the sync word at all ten bit
// offsets of the lane's last three words, confirm a match by the label word
// two beats later, and lock when the same offset and label come back exactly
// one period after the first sighting. A locked lane checks each marker where
// its period counter predicts it, shifts its words into the delay line, and
// regenerates its PRBS at the delay line output to count bit errors.
module acf_lane_align #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    phy_word,
    phy_err,
    restart,
    sync_tol,
    loss_markers,
    aligned,
    delay,
    marker_first,
    marker_beat,
    check_beat,
    locked,
    label,
    offset,
    marker,
    good_marker,
    bad_marker,
    loss,
    out_word,
    out_err,
    prbs_errs
);

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;

  // PHY word and its error flag
  input wire [LANE_W-1:0] phy_word;
  input wire phy_err;

  // Control and thresholds in force
  input wire restart;
  input wire [TOL_W-1:0] sync_tol;
  input wire [LOSS_W-1:0] loss_markers;

  // Placement from the deskew and beat kind from the remap
  input wire aligned;
  input wire [DELAY_W-1:0] delay;
  input wire marker_first;
  input wire marker_beat;
  input wire check_beat;

  // Lock state and marker events
  output wire locked;
  output wire [LABEL_W-1:0] label;
  output wire [OFFSET_W-1:0] offset;
  output wire marker;
  output wire good_marker;
  output wire bad_marker;
  output wire loss;

  // Delay line output and PRBS errors
  output wire [LANE_W-1:0] out_word;
  output wire out_err;
  output wire [PRBS_ERR_W-1:0] prbs_errs;

  localparam integer WINDOW_W = 3 * LANE_W;
  localparam integer ENTRY_W = LANE_W + 1;
  localparam integer DIST_W = 5;
  localparam integer COUNT_STAGES = RMP_CHECK_LAG - 1;
  localparam [LOSS_W:0] ONE_BAD = 1;
  localparam [LABEL_W-1:0] LABEL_LIMIT = PHYS_LANES[LABEL_W-1:0];
  localparam [LABEL_W-1:0] FRAMING = FRAMING_LABEL[LABEL_W-1:0];
  localparam [LABEL_W-1:0] FIRST_SPARE = FIRST_SPARE_LABEL[LABEL_W-1:0];

  // Input register and the two words before it
  reg [LANE_W-1:0] aln_word_q;
  reg aln_err_q;
  reg [LANE_W-1:0] aln_word_d1_q;
  reg aln_err_d1_q;
  reg [LANE_W-1:0] aln_word_d2_q;

  // Search
  reg [LANE_W-1:0] aln_hit_q;
  reg [LANE_W-1:0] aln_hit_d2_q;
  reg aln_cand_q;
  reg [LABEL_W-1:0] aln_cand_label_q;
  reg [PERIOD_W-1:0] aln_count_q;

  // Lock and marker check
  reg aln_locked_q;
  reg [LABEL_W-1:0] aln_label_q;
  reg [OFFSET_W-1:0] aln_offset_q;
  reg [LOSS_W-1:0] aln_bad_count_q;
  reg [DIST_W-1:0] aln_dist_q;
  reg aln_sync_ok_q;
  reg aln_marker_q;
  reg aln_good_q;
  reg aln_bad_q;
  reg aln_loss_q;

  // Delay line and output register
  reg [DELAY_STAGES*ENTRY_W-1:0] aln_line_q;
  reg [LANE_W-1:0] aln_out_word_q;
  reg aln_out_err_q;

  // PRBS check
  reg [PRBS_W-1:0] aln_prbs_q;
  reg aln_seeded_q;
  reg aln_placed_q;
  reg [LANE_W-1:0] aln_diff_q;
  reg [COUNT_STAGES*PRBS_ERR_W-1:0] aln_errs_q;

  wire [WINDOW_W-1:0] aln_window;
  wire [LANE_W-1:0] aln_hit;
  wire [LANE_W-1:0] aln_label_ok;
  wire [LANE_W*LABEL_W-1:0] aln_label_at;
  wire [LANE_W-1:0] aln_sight;
  wire aln_sight_any;
  reg [OFFSET_W-1:0] aln_sight_offset;
  reg [LABEL_W-1:0] aln_sight_label;
  wire aln_due;
  wire aln_lock_hit;
  wire aln_take;
  reg [SYNC_W-1:0] aln_selected;
  wire [ENTRY_W-1:0] aln_shifted;
  wire aln_check;
  reg aln_label_pass;
  wire aln_label_same;
  wire aln_good;
  wire aln_bad;
  wire aln_other;
  wire [LOSS_W:0] aln_bad_next;
  wire [LOSS_W:0] aln_loss_limit;
  wire aln_lost;
  reg [ENTRY_W-1:0] aln_line_out;
  wire [PRBS_W-1:0] aln_seed;
  wire aln_counted;

  // Label word: L, ~L, L, parity of L, inverse parity
  function label_word_pass;
    input [LABEL_WORD_W-1:0] word;
    reg [LABEL_W-1:0] value;
    begin
      value = word[LABEL_W-1:0];
      label_word_pass = (word[2*LABEL_W-1:LABEL_W] == ~value)
          && (word[3*LABEL_W-1:2*LABEL_W] == value)
          && (word[3*LABEL_W] == ^value)
          && (word[3*LABEL_W+1] == ~^value)
          && (value < LABEL_LIMIT);
    end
  endfunction

  function [2:0] ones5;
    input [4:0] bits;
    begin
      ones5 = ({2'b0, bits[0]} + {2'b0, bits[1]}) + ({2'b0, bits[2]} + {2'b0, bits[3]})
          + {2'b0, bits[4]};
    end
  endfunction

  function [3:0] ones10;
    input [9:0] bits;
    begin
      ones10 = {1'b0, ones5(bits[4:0])} + {1'b0, ones5(bits[9:5])};
    end
  endfunction

  // Ten PRBS steps; bit i of the word is the bit made in step i
  function [PRBS_W-1:0] prbs_advance;
    input [PRBS_W-1:0] state;
    integer i;
    begin
      prbs_advance = state;
      for (i = 0; i < LANE_W; i = i + 1) begin
        prbs_advance = {
          prbs_advance[PRBS_W-2:0], prbs_advance[PRBS_W-1] ^ prbs_advance[PRBS_TAP-1]
        };
      end
    end
  endfunction

  function [LANE_W-1:0] prbs_word;
    input [PRBS_W-1:0] state;
    integer i;
    begin
      prbs_word = {LANE_W{1'b0}};
      for (i = 0; i < LANE_W; i = i + 1) begin
        prbs_word[i] = state[PRBS_W-1-i] ^ state[PRBS_TAP-1-i];
      end
    end
  endfunction

  // Input register and window
  always @(posedge clk) begin
    aln_word_q <= phy_word;
    aln_err_q <= phy_err;
    aln_word_d1_q <= aln_word_q;
    aln_err_d1_q <= aln_err_q;
    aln_word_d2_q <= aln_word_d1_q;
  end

  assign aln_window = {aln_word_q, aln_word_d1_q, aln_word_d2_q};

  // Offset o looks at window bit 10 for o = 0 and bit o otherwise, so that at
  // offset 0 the shifter passes the input register straight through and every
  // offset keeps the two-cycle budget to stage 0.
  genvar g;
  generate
    for (g = 0; g < LANE_W; g = g + 1) begin : g_offset
      localparam integer POS = (g == 0) ? LANE_W : g;
      assign aln_hit[g] = aln_window[POS+:SYNC_W] == SYNC_WORD;
      assign aln_label_ok[g] = label_word_pass(aln_window[POS+:LABEL_WORD_W]);
      assign aln_label_at[g*LABEL_W+:LABEL_W] = aln_window[POS+:LABEL_W];
    end
  endgenerate

  // Sync hits wait two beats for their label word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_hit_q <= {LANE_W{1'b0}};
      aln_hit_d2_q <= {LANE_W{1'b0}};
    end else if (restart) begin
      aln_hit_q <= {LANE_W{1'b0}};
      aln_hit_d2_q <= {LANE_W{1'b0}};
    end else begin
      aln_hit_q <= aln_hit;
      aln_hit_d2_q <= aln_hit_q;
    end
  end

  // Sighting. The sync word differs from itself shifted by 1 to 9 bits, so at
  // most one offset hits in a cycle and the selects below are one-hot.
  assign aln_sight = aln_hit_d2_q & aln_label_ok;
  assign aln_sight_any = |aln_sight;

  always @* begin : p_sight
    integer o;
    integer b;
    aln_sight_offset = {OFFSET_W{1'b0}};
    aln_sight_label  = {LABEL_W{1'b0}};
    for (o = 0; o < LANE_W; o = o + 1) begin
      for (b = 0; b < OFFSET_W; b = b + 1) begin
        if (o[b]) aln_sight_offset[b] = aln_sight_offset[b] | aln_sight[o];
      end
      aln_sight_label = aln_sight_label
          | ({LABEL_W{aln_sight[o]}} & aln_label_at[o*LABEL_W+:LABEL_W]);
    end
  end

  // Candidate and lock
  assign aln_due = aln_count_q == {PERIOD_W{1'b0}};
  assign aln_lock_hit = aln_cand_q && aln_due && aln_sight_any
      && (aln_sight_offset == aln_offset_q) && (aln_sight_label == aln_cand_label_q);
  assign aln_take = !restart && !aln_locked_q && aln_sight_any && !aln_lock_hit
      && (!aln_cand_q || aln_due);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_cand_q <= 1'b0;
      aln_cand_label_q <= {LABEL_W{1'b0}};
      aln_count_q <= {PERIOD_W{1'b0}};
    end else begin
      if (restart || aln_lock_hit) aln_cand_q <= 1'b0;
      else if (aln_take) aln_cand_q <= 1'b1;
      else if (aln_due) aln_cand_q <= 1'b0;

      if (aln_take) aln_cand_label_q <= aln_sight_label;

      if (aln_take) aln_count_q <= {{(PERIOD_W - 1) {1'b0}}, 1'b1};
      else aln_count_q <= aln_count_q + 1'b1;
    end
  end

  // Window at the locked offset: the shifter's word on top, stage 0 below
  always @* begin : p_select
    integer o;
    aln_selected   = aln_window[LANE_W+:SYNC_W];
    aln_label_pass = aln_label_ok[0];
    for (o = 1; o < LANE_W; o = o + 1) begin
      if (aln_offset_q == o[OFFSET_W-1:0]) begin
        aln_selected   = aln_window[o+:SYNC_W];
        aln_label_pass = aln_label_ok[o];
      end
    end
  end

  assign aln_shifted = {
    aln_err_q | (aln_err_d1_q & (aln_offset_q != {OFFSET_W{1'b0}})), aln_selected[SYNC_W-1:LANE_W]
  };

  // Sync distance two beats before the label word is checked
  always @(posedge clk) begin
    aln_dist_q <= {1'b0, ones10(aln_selected[LANE_W-1:0] ^ SYNC_WORD[LANE_W-1:0])} +
        {1'b0, ones10(aln_selected[SYNC_W-1:LANE_W] ^ SYNC_WORD[SYNC_W-1:LANE_W])};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aln_sync_ok_q <= 1'b0;
    else aln_sync_ok_q <= aln_dist_q <= {{(DIST_W - TOL_W) {1'b0}}, sync_tol};
  end

  // Marker check of a locked lane
  assign aln_check = aln_locked_q && aln_due;
  assign aln_label_same = aln_label_pass && (aln_selected[LABEL_W-1:0] == aln_label_q);
  assign aln_good = aln_sync_ok_q && aln_label_same;
  assign aln_bad = !aln_sync_ok_q || !aln_label_pass;
  assign aln_other = aln_sync_ok_q && aln_label_pass && !aln_label_same;
  assign aln_bad_next = {1'b0, aln_bad_count_q} + ONE_BAD;
  assign aln_loss_limit = (loss_markers == {LOSS_W{1'b0}}) ? ONE_BAD : {1'b0, loss_markers};
  assign aln_lost = aln_check && (aln_other || (aln_bad && (aln_bad_next >= aln_loss_limit)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_locked_q <= 1'b0;
      aln_label_q <= {LABEL_W{1'b0}};
      aln_offset_q <= {OFFSET_W{1'b0}};
      aln_bad_count_q <= {LOSS_W{1'b0}};
      aln_marker_q <= 1'b0;
      aln_good_q <= 1'b0;
      aln_bad_q <= 1'b0;
      aln_loss_q <= 1'b0;
    end else begin
      aln_locked_q <= !restart && (aln_lock_hit || (aln_locked_q && !aln_lost));
      aln_marker_q <= !restart && (aln_lock_hit || aln_check);
      aln_good_q <= !restart && (aln_lock_hit || (aln_check && aln_good));
      aln_bad_q <= !restart && aln_check && aln_bad;
      aln_loss_q <= aln_locked_q && (restart || aln_lost);

      if (aln_lock_hit) aln_label_q <= aln_cand_label_q;
      if (aln_take) aln_offset_q <= aln_sight_offset;

      if (restart || aln_lock_hit || (aln_check && (aln_good || aln_lost))) begin
        aln_bad_count_q <= {LOSS_W{1'b0}};
      end else if (aln_check && aln_bad) begin
        aln_bad_count_q <= aln_bad_next[LOSS_W-1:0];
      end
    end
  end

  // Delay line and output register
  always @(posedge clk) begin : p_line
    integer k;
    aln_line_q[ENTRY_W-1:0] <= aln_shifted;
    for (k = 1; k < DELAY_STAGES; k = k + 1) begin
      aln_line_q[k*ENTRY_W+:ENTRY_W] <= aln_line_q[(k-1)*ENTRY_W+:ENTRY_W];
    end
  end

  always @* begin : p_line_out
    integer k;
    aln_line_out = aln_line_q[ENTRY_W-1:0];
    for (k = 1; k < DELAY_STAGES; k = k + 1) begin
      if (delay == k[DELAY_W-1:0]) aln_line_out = aln_line_q[k*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    aln_out_word_q <= aln_line_out[LANE_W-1:0];
    aln_out_err_q  <= aln_line_out[LANE_W];
  end

  // PRBS regenerated at the output register
  assign aln_seed = {1'b1, aln_label_q, PRBS_SEED_LOW};

  always @(posedge clk) begin
    if (marker_first) aln_prbs_q <= aln_seed;
    else if (!marker_beat) aln_prbs_q <= prbs_advance(aln_prbs_q);
  end

  // A lane compares nothing until its PRBS has been seeded from the label it
  // locked on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aln_seeded_q <= 1'b0;
    else if (!aln_locked_q) aln_seeded_q <= 1'b0;
    else if (marker_first) aln_seeded_q <= 1'b1;
  end

  // The output register follows a new delay one cycle after placement, and
  // the counts reach prbs_errs RMP_CHECK_LAG cycles later. So a word is
  // compared only when the lane was placed before and while it was output,
  // or the last words taken at the old delay would count as errors.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aln_placed_q <= 1'b0;
    else aln_placed_q <= aligned;
  end

  always @(posedge clk) begin
    if (marker_beat || !aln_seeded_q || !aln_placed_q || !aligned) aln_diff_q <= {LANE_W{1'b0}};
    else aln_diff_q <= aln_out_word_q ^ prbs_word(aln_prbs_q);
  end

  // Error counts, delayed to meet check_beat
  always @(posedge clk) begin : p_errs
    integer k;
    aln_errs_q[PRBS_ERR_W-1:0] <= ones10(aln_diff_q);
    for (k = 1; k < COUNT_STAGES; k = k + 1) begin
      aln_errs_q[k*PRBS_ERR_W+:PRBS_ERR_W] <= aln_errs_q[(k-1)*PRBS_ERR_W+:PRBS_ERR_W];
    end
  end

  assign aln_counted = aligned && (aln_label_q != FRAMING)
      && (check_beat || (aln_label_q >= FIRST_SPARE));

  // Outputs
  assign locked = aln_locked_q;
  assign label = aln_label_q;
  assign offset = aln_offset_q;
  assign marker = aln_marker_q;
  assign good_marker = aln_good_q;
  assign bad_marker = aln_bad_q;
  assign loss = aln_loss_q;
  assign out_word = aln_out_word_q;
  assign out_err = aln_out_err_q;
  assign prbs_errs = aln_counted ? aln_errs_q[(COUNT_STAGES-1)*PRBS_ERR_W+:PRBS_ERR_W]
      : {PRBS_ERR_W{1'b0}};

endmodule
