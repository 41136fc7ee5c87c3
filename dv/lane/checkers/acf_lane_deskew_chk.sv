// Assertions bound into every acf_lane_deskew instance
module acf_lane_deskew_chk #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    aln_locked,
    aln_label,
    aln_marker,
    rxs_restart,
    rxs_cfg_valid,
    dsk_restart,
    dsk_delay,
    dsk_aligned,
    dsk_out_of_range,
    dsk_t_valid,
    dsk_marker_first,
    dsk_marker_beat,
    dsk_skew_error,
    dsk_lane_lost,
    dsk_t_q
);

  `include "acf_lane_defs.vh"
  input logic clk;
  input logic rst_n;
  input logic [PHYS_LANES-1:0] aln_locked;
  input logic [PHYS_LANES*LABEL_W-1:0] aln_label;
  input logic [PHYS_LANES-1:0] aln_marker;
  input logic rxs_restart;
  input logic rxs_cfg_valid;
  input logic dsk_restart;
  input logic [PHYS_LANES*DELAY_W-1:0] dsk_delay;
  input logic [PHYS_LANES-1:0] dsk_aligned;
  input logic [PHYS_LANES-1:0] dsk_out_of_range;
  input logic dsk_t_valid;
  input logic dsk_marker_first;
  input logic dsk_marker_beat;
  input logic dsk_skew_error;
  input logic dsk_lane_lost;
  input logic [PERIOD_W-1:0] dsk_t_q;

  localparam int WAIT_CYCLES = FRAMING_WAIT_PERIODS * AM_PERIOD;

  // Own cycle count modulo the period, from the end of reset
  logic [PERIOD_W-1:0] count;
  logic [PHYS_LANES-1:0] framing;
  logic [PHYS_LANES-1:0] aligned_before;
  logic [MARKER_BEATS-2:0] first_before;
  int wait_cycles;
  logic framing_aligned;
  logic lost_any;
  logic [PHYS_LANES-1:0] locked_before;

  always_comb begin
    for (int p = 0; p < PHYS_LANES; p++)
    framing[p] = aln_label[p*LABEL_W+:LABEL_W] == FRAMING_LABEL;
  end

  // A lost lane's hold does not count as aligned for the restart rules
  assign framing_aligned = |(dsk_aligned & aln_locked & framing);
  assign lost_any = |(aligned_before & locked_before & ~aln_locked) && !dsk_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      aligned_before <= '0;
      locked_before <= '0;
      first_before <= '0;
      wait_cycles <= 0;
    end else begin
      count <= count + 1'b1;
      aligned_before <= dsk_aligned;
      locked_before <= aln_locked;
      first_before <= {first_before[MARKER_BEATS-3:0], dsk_marker_first};
      if (dsk_restart || framing_aligned) wait_cycles <= 0;
      else wait_cycles <= wait_cycles + 1;
    end
  end

  // Common marker time
  a_t_constant :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_t_valid && $past(
      dsk_t_valid
  ) |-> dsk_t_q == $past(
      dsk_t_q
  ));

  a_t_set_by_framing_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dsk_t_valid
  ) |-> $past(
      |(aln_marker & aln_locked & framing) && !dsk_restart
  ));

  a_t_value :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dsk_t_valid
  ) |-> dsk_t_q == PERIOD_W'($past(
      count
  ) + SKEW_WORDS));

  a_t_cleared_by_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(dsk_t_valid) |-> dsk_restart);

  // Placement
  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    dsk_restart |-> !dsk_t_valid && dsk_aligned == '0 && dsk_out_of_range == '0);

  a_aligned_needs_t :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|(dsk_aligned | dsk_out_of_range)) |-> dsk_t_valid);

  a_out_of_range_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (dsk_out_of_range & ~aln_locked) == '0);

  a_aligned_or_out_of_range :
  assert property (@(posedge clk) disable iff (!rst_n) (dsk_aligned & dsk_out_of_range) == '0);

  generate
    for (genvar p = 0; p < PHYS_LANES; p++) begin : g_lane
      logic [DELAY_W-1:0] delay;
      logic [DELAY_W-1:0] delay_before;
      assign delay = dsk_delay[p*DELAY_W+:DELAY_W];

      always_ff @(posedge clk) delay_before <= delay;

      a_delay_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsk_aligned[p] |-> int'(delay) <= 2 * SKEW_WORDS);

      // A lost lane stays placed only until its marker leaves the delay line
      a_aligned_locked :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsk_aligned[p] && !aln_locked[p] |-> $past(
          dsk_aligned[p]
      ));

      a_hold_ends :
      assert property (@(posedge clk) disable iff (!rst_n)
        !aln_locked[p] [* DELAY_STAGES] |-> !dsk_aligned[p]);

      a_delay_steady :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsk_aligned[p] && aligned_before[p] |-> delay == delay_before);

      // The marker time plus the delay is T for every aligned lane, so all
      // their markers leave the delay lines together.
      a_marker_meets_t :
      assert property (@(posedge clk) disable iff (!rst_n)
        aln_marker[p] && dsk_aligned[p] |-> PERIOD_W'(count + delay) == dsk_t_q);

      a_out_of_range_stays :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsk_out_of_range[p] && aln_locked[p] && !dsk_restart |=>
          dsk_out_of_range[p] || !aln_locked[p] || dsk_restart);
    end
  endgenerate

  // Marker beats at the delay line outputs
  a_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    dsk_marker_first == (dsk_t_valid &&
      count == PERIOD_W'(dsk_t_q - PERIOD_W'(ALN_MARK_LAG) + 1'b1)));

  a_marker_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    dsk_marker_beat == (dsk_marker_first || |first_before));

  // Restarts
  a_restart_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) !rxs_cfg_valid |=> dsk_restart);

  a_restart_register :
  assert property (@(posedge clk) disable iff (!rst_n) rxs_restart |=> dsk_restart);

  a_restart_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_cycles == WAIT_CYCLES - 1 && !framing_aligned && !dsk_restart |=> dsk_restart);

  a_restart_cause :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_restart && $past(
      rst_n
  ) |-> $past(
      !rxs_cfg_valid || rxs_restart || lost_any || wait_cycles == WAIT_CYCLES - 1
  ));

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= WAIT_CYCLES);

  // Events
  a_lane_lost :
  assert property (@(posedge clk) disable iff (!rst_n) lost_any |=> dsk_lane_lost);

  a_lane_lost_cause :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_lane_lost |-> $past(lost_any));

  a_skew_error_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_skew_error |-> $past(
      |(aln_marker & aln_locked) && !dsk_restart
  ));

  c_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n) dsk_skew_error);

  c_lane_lost :
  cover property (@(posedge clk) disable iff (!rst_n) dsk_lane_lost && |dsk_aligned);

  c_restart_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_cycles == WAIT_CYCLES - 1 && !framing_aligned);

endmodule

bind acf_lane_deskew acf_lane_deskew_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_deskew_chk (
    .clk(clk),
    .rst_n(rst_n),
    .aln_locked(aln_locked),
    .aln_label(aln_label),
    .aln_marker(aln_marker),
    .rxs_restart(rxs_restart),
    .rxs_cfg_valid(rxs_cfg_valid),
    .dsk_restart(dsk_restart),
    .dsk_delay(dsk_delay),
    .dsk_aligned(dsk_aligned),
    .dsk_out_of_range(dsk_out_of_range),
    .dsk_t_valid(dsk_t_valid),
    .dsk_marker_first(dsk_marker_first),
    .dsk_marker_beat(dsk_marker_beat),
    .dsk_skew_error(dsk_skew_error),
    .dsk_lane_lost(dsk_lane_lost),
    .dsk_t_q(dsk_t_q)
);
