// Original and mutated lane deskew on shared inputs
module m66_harness (
    clk,
    rst_n,
    aln_locked,
    aln_label,
    aln_marker,
    rxs_restart,
    rxs_cfg_valid
);

  // Default build
  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 2048;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PHYS_LANES-1:0] aln_locked;
  input wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  input wire [PHYS_LANES-1:0] aln_marker;
  input wire rxs_restart;
  input wire rxs_cfg_valid;

  localparam integer OUT_W = 1 + PHYS_LANES * DELAY_W + 2 * PHYS_LANES + 5;
  localparam integer WAIT_W = acf_lane_clog2(FRAMING_WAIT_PERIODS * AM_PERIOD);
  localparam integer STATE_W = PERIOD_W + 1 + 4 * PHYS_LANES + 2 * PHYS_LANES * DELAY_W + 1 + WAIT_W + MARKER_BEATS + 2;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;
  wire [STATE_W-1:0] gold_state;
  wire [STATE_W-1:0] gate_state;
  wire [PERIOD_W-1:0] gold_t;
  wire [PERIOD_W-1:0] gate_t;
  wire gold_t_valid;

  // Reset in the first step, free afterwards
  always @(*) begin
    if ($initstate) assume (!rst_n);
  end

  // Every output in every step. We also assert every register equal, so that
  // induction closes in one step. T alone may differ while it is not valid,
  // because nothing reads it then.
  always @(*) begin
    assert (gold_out == gate_out);
    assert (gold_state == gate_state);
    assert (!gold_t_valid || gold_t == gate_t);
  end

  gold_deskew gold (
      .clk(clk),
      .rst_n(rst_n),
      .aln_locked(aln_locked),
      .aln_label(aln_label),
      .aln_marker(aln_marker),
      .rxs_restart(rxs_restart),
      .rxs_cfg_valid(rxs_cfg_valid),
      .dsk_restart(gold_out[0]),
      .dsk_delay(gold_out[1+:PHYS_LANES*DELAY_W]),
      .dsk_aligned(gold_out[1+PHYS_LANES*DELAY_W+:PHYS_LANES]),
      .dsk_out_of_range(gold_out[1+PHYS_LANES*DELAY_W+PHYS_LANES+:PHYS_LANES]),
      .dsk_t_valid(gold_out[OUT_W-5]),
      .dsk_marker_first(gold_out[OUT_W-4]),
      .dsk_marker_beat(gold_out[OUT_W-3]),
      .dsk_skew_error(gold_out[OUT_W-2]),
      .dsk_lane_lost(gold_out[OUT_W-1]),
      .dsk_count_q(gold_state[0+:PERIOD_W]),
      .dsk_t_valid_q(gold_state[PERIOD_W]),
      .dsk_placed_q(gold_state[PERIOD_W+1+:PHYS_LANES]),
      .dsk_live_q(gold_state[PERIOD_W+1+PHYS_LANES+:PHYS_LANES]),
      .dsk_range_bad_q(gold_state[PERIOD_W+1+2*PHYS_LANES+:PHYS_LANES]),
      .dsk_was_aligned_q(gold_state[PERIOD_W+1+3*PHYS_LANES+:PHYS_LANES]),
      .dsk_delay_q(gold_state[PERIOD_W+1+4*PHYS_LANES+:PHYS_LANES*DELAY_W]),
      .dsk_hold_q(gold_state[PERIOD_W+1+4*PHYS_LANES+PHYS_LANES*DELAY_W+:PHYS_LANES*DELAY_W]),
      .dsk_restart_q(gold_state[STATE_W-WAIT_W-MARKER_BEATS-3]),
      .dsk_wait_q(gold_state[STATE_W-WAIT_W-MARKER_BEATS-2+:WAIT_W]),
      .dsk_marker_q(gold_state[STATE_W-MARKER_BEATS-2+:MARKER_BEATS]),
      .dsk_skew_error_q(gold_state[STATE_W-2]),
      .dsk_lane_lost_q(gold_state[STATE_W-1]),
      .dsk_t_q(gold_t)
  );

  gate_deskew gate (
      .clk(clk),
      .rst_n(rst_n),
      .aln_locked(aln_locked),
      .aln_label(aln_label),
      .aln_marker(aln_marker),
      .rxs_restart(rxs_restart),
      .rxs_cfg_valid(rxs_cfg_valid),
      .dsk_restart(gate_out[0]),
      .dsk_delay(gate_out[1+:PHYS_LANES*DELAY_W]),
      .dsk_aligned(gate_out[1+PHYS_LANES*DELAY_W+:PHYS_LANES]),
      .dsk_out_of_range(gate_out[1+PHYS_LANES*DELAY_W+PHYS_LANES+:PHYS_LANES]),
      .dsk_t_valid(gate_out[OUT_W-5]),
      .dsk_marker_first(gate_out[OUT_W-4]),
      .dsk_marker_beat(gate_out[OUT_W-3]),
      .dsk_skew_error(gate_out[OUT_W-2]),
      .dsk_lane_lost(gate_out[OUT_W-1]),
      .dsk_count_q(gate_state[0+:PERIOD_W]),
      .dsk_t_valid_q(gate_state[PERIOD_W]),
      .dsk_placed_q(gate_state[PERIOD_W+1+:PHYS_LANES]),
      .dsk_live_q(gate_state[PERIOD_W+1+PHYS_LANES+:PHYS_LANES]),
      .dsk_range_bad_q(gate_state[PERIOD_W+1+2*PHYS_LANES+:PHYS_LANES]),
      .dsk_was_aligned_q(gate_state[PERIOD_W+1+3*PHYS_LANES+:PHYS_LANES]),
      .dsk_delay_q(gate_state[PERIOD_W+1+4*PHYS_LANES+:PHYS_LANES*DELAY_W]),
      .dsk_hold_q(gate_state[PERIOD_W+1+4*PHYS_LANES+PHYS_LANES*DELAY_W+:PHYS_LANES*DELAY_W]),
      .dsk_restart_q(gate_state[STATE_W-WAIT_W-MARKER_BEATS-3]),
      .dsk_wait_q(gate_state[STATE_W-WAIT_W-MARKER_BEATS-2+:WAIT_W]),
      .dsk_marker_q(gate_state[STATE_W-MARKER_BEATS-2+:MARKER_BEATS]),
      .dsk_skew_error_q(gate_state[STATE_W-2]),
      .dsk_lane_lost_q(gate_state[STATE_W-1]),
      .dsk_t_q(gate_t)
  );

  assign gold_t_valid = gold_state[PERIOD_W];

endmodule
