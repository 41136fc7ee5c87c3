// Lock, marker and PRBS assertions bound into every acf_lane_align instance
module acf_lane_align_chk #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    phy_word,
    restart,
    loss_markers,
    aligned,
    check_beat,
    locked,
    label,
    offset,
    marker,
    good_marker,
    bad_marker,
    loss,
    prbs_errs,
    aln_hit
);

  `include "acf_lane_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [LANE_W-1:0] phy_word;
  input logic restart;
  input logic [LOSS_W-1:0] loss_markers;
  input logic aligned;
  input logic check_beat;
  input logic locked;
  input logic [LABEL_W-1:0] label;
  input logic [OFFSET_W-1:0] offset;
  input logic marker;
  input logic good_marker;
  input logic bad_marker;
  input logic loss;
  input logic [PRBS_ERR_W-1:0] prbs_errs;
  input logic [LANE_W-1:0] aln_hit;

  localparam int HISTORY_W = 5 * LANE_W;
  localparam int SINCE_MAX = AM_PERIOD + 4;

  // The last five PHY words, newest on top. In the cycle that the unit
  // decides on a sighting, its sync word sits 20 bits below its label word.
  logic [HISTORY_W-1:0] history;
  logic seen;
  logic [OFFSET_W-1:0] seen_offset;
  logic [LABEL_W-1:0] seen_label;
  logic restart_d1;
  logic restart_d2;
  logic counted;

  // Sightings of the last period, one entry a cycle
  logic [PERIOD_W-1:0] slot;
  logic ring_seen[AM_PERIOD];
  logic [OFFSET_W-1:0] ring_offset[AM_PERIOD];
  logic [LABEL_W-1:0] ring_label[AM_PERIOD];
  logic now_seen_q;
  logic [OFFSET_W-1:0] now_offset_q;
  logic [LABEL_W-1:0] now_label_q;
  logic then_seen_q;
  logic [OFFSET_W-1:0] then_offset_q;
  logic [LABEL_W-1:0] then_label_q;

  int since_reset;
  int since_restart;
  int since_marker;
  int bad_run;
  int loss_limit;

  function automatic logic label_ok(logic [LABEL_WORD_W-1:0] word);
    logic [LABEL_W-1:0] value;
    value = word[LABEL_W-1:0];
    return word[11:6] == ~value && word[17:12] == value && word[18] == ^value &&
        word[19] == !(^value) && int'(value) < PHYS_LANES;
  endfunction

  always_ff @(posedge clk) history <= {phy_word, history[HISTORY_W-1:LANE_W]};

  always_comb begin
    seen = 1'b0;
    seen_offset = '0;
    seen_label = '0;
    for (int bit_pos = 1; bit_pos <= LANE_W; bit_pos++) begin
      logic [SYNC_W-1:0] sync;
      logic [LABEL_WORD_W-1:0] word;
      sync = history[bit_pos+:SYNC_W];
      word = history[bit_pos+SYNC_W+:LABEL_WORD_W];
      if (sync == SYNC_WORD && label_ok(word)) begin
        seen = 1'b1;
        seen_offset = OFFSET_W'(bit_pos % LANE_W);
        seen_label = word[LABEL_W-1:0];
      end
    end
  end

  // A restart in the two cycles before a sighting or in its own cycle drops it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_d1 <= 1'b0;
      restart_d2 <= 1'b0;
    end else begin
      restart_d1 <= restart;
      restart_d2 <= restart_d1;
    end
  end

  assign counted = seen && !restart && !restart_d1 && !restart_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else slot <= slot + 1'b1;
  end

  always_ff @(posedge clk) begin
    then_seen_q <= ring_seen[slot];
    then_offset_q <= ring_offset[slot];
    then_label_q <= ring_label[slot];
    ring_seen[slot] <= counted;
    ring_offset[slot] <= seen_offset;
    ring_label[slot] <= seen_label;
    now_seen_q <= counted;
    now_offset_q <= seen_offset;
    now_label_q <= seen_label;
  end

  // Cycle counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset   <= 0;
      since_restart <= 0;
      since_marker  <= SINCE_MAX;
    end else begin
      if (since_reset < SINCE_MAX) since_reset <= since_reset + 1;
      if (restart) since_restart <= 0;
      else if (since_restart < SINCE_MAX) since_restart <= since_restart + 1;
      if (marker) since_marker <= 1;
      else if (since_marker < SINCE_MAX) since_marker <= since_marker + 1;
    end
  end

  // Bad markers in a row since the lock or the last good marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bad_run <= 0;
    else if (!locked || good_marker) bad_run <= 0;
    else if (bad_marker) bad_run <= bad_run + 1;
  end

  always_ff @(posedge clk) loss_limit <= (loss_markers == '0) ? 1 : int'(loss_markers);

  // Lock
  a_lock_two_sightings :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      locked
  ) |-> now_seen_q && now_offset_q == offset && now_label_q == label && since_reset >
      AM_PERIOD + 1 && then_seen_q && then_offset_q == offset && then_label_q == label);

  a_lock_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(locked) |-> since_restart > AM_PERIOD);

  a_restart_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !locked && !marker);

  a_label_stable :
  assert property (@(posedge clk) disable iff (!rst_n) locked && $past(
      locked
  ) |-> $stable(
      label
  ) && $stable(
      offset
  ));

  a_locked_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked |-> offset < LANE_W && label < PHYS_LANES);

  a_hit_one_offset :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aln_hit));

  // Markers
  a_marker_when_locked :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> locked || loss);

  a_marker_at_lock :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      locked
  ) |-> marker && good_marker && !bad_marker);

  a_marker_period :
  assert property (@(posedge clk) disable iff (!rst_n) marker && $past(
      locked
  ) |-> since_marker == AM_PERIOD);

  a_marker_due :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      locked
  ) && !$past(
      restart
  ) && since_marker == AM_PERIOD |-> marker);

  a_result_with_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    good_marker || bad_marker |-> marker && !(good_marker && bad_marker));

  a_no_result_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker && !good_marker && !bad_marker |-> loss && !locked);

  // Loss
  a_loss_is_fall :
  assert property (@(posedge clk) disable iff (!rst_n) loss == ($past(locked) && !locked));

  a_loss_cause :
  assert property (@(posedge clk) disable iff (!rst_n) loss |-> $past(
      restart
  ) || (marker && !good_marker));

  a_loss_on_bad_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker && bad_marker |-> loss == (bad_run + 1 >= loss_limit));

  // PRBS count
  a_prbs_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
    prbs_errs != '0 |-> aligned && label != FRAMING_LABEL &&
      (check_beat || label >= FIRST_SPARE_LABEL));

  a_prbs_range :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_errs <= LANE_W);

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(locked));

  c_loss_bad_run :
  cover property (@(posedge clk) disable iff (!rst_n) loss && bad_marker);

  c_loss_other_label :
  cover property (@(posedge clk) disable iff (!rst_n)
    loss && marker && !good_marker && !bad_marker);

  c_loss_restart :
  cover property (@(posedge clk) disable iff (!rst_n) loss && !marker);

  c_prbs_errors :
  cover property (@(posedge clk) disable iff (!rst_n) prbs_errs != '0);

endmodule

bind acf_lane_align acf_lane_align_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_align_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phy_word(phy_word),
    .restart(restart),
    .loss_markers(loss_markers),
    .aligned(aligned),
    .check_beat(check_beat),
    .locked(locked),
    .label(label),
    .offset(offset),
    .marker(marker),
    .good_marker(good_marker),
    .bad_marker(bad_marker),
    .loss(loss),
    .prbs_errs(prbs_errs),
    .aln_hit(aln_hit)
);
