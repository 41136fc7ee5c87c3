// Lane deskew. A free-running counter modulo AM_PERIOD gives the common
// marker time T, which only a lane with the framing label sets, at its marker.
// Every other locked lane is placed at its own marker with the delay that
// brings it to T, and a lane outside [0, 2 * SKEW_WORDS] stays out of range
// until it loses lock. Restarts clear T and every placement.
module acf_lane_deskew #(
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
    dsk_lane_lost
);

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;

  // Per-lane alignment
  input wire [PHYS_LANES-1:0] aln_locked;
  input wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  input wire [PHYS_LANES-1:0] aln_marker;

  // Receive configuration
  input wire rxs_restart;
  input wire rxs_cfg_valid;

  // Placement
  output wire dsk_restart;
  output wire [PHYS_LANES*DELAY_W-1:0] dsk_delay;
  output wire [PHYS_LANES-1:0] dsk_aligned;
  output wire [PHYS_LANES-1:0] dsk_out_of_range;
  output wire dsk_t_valid;
  output wire dsk_marker_first;
  output wire dsk_marker_beat;
  output wire dsk_skew_error;
  output wire dsk_lane_lost;

  localparam integer MAX_DELAY_VALUE = 2 * SKEW_WORDS;
  localparam integer WAIT_CYCLES = FRAMING_WAIT_PERIODS * AM_PERIOD;
  localparam integer WAIT_W = acf_lane_clog2(WAIT_CYCLES);
  localparam integer WAIT_LAST_VALUE = WAIT_CYCLES - 1;
  localparam [PERIOD_W-1:0] SKEW_DELAY = SKEW_WORDS[PERIOD_W-1:0];
  localparam [PERIOD_W-1:0] MAX_DELAY = MAX_DELAY_VALUE[PERIOD_W-1:0];
  localparam [PERIOD_W-1:0] FIRST_LEAD = ALN_MARK_LAG[PERIOD_W-1:0];
  localparam [WAIT_W-1:0] WAIT_LAST = WAIT_LAST_VALUE[WAIT_W-1:0];
  localparam [LABEL_W-1:0] FRAMING = FRAMING_LABEL[LABEL_W-1:0];
  // A lost lane's marker reaches its delay line output this many cycles
  // before the end of its delay, counted from the loss
  localparam integer HOLD_LEAD_VALUE = ALN_MARK_LAG - 1;
  localparam [DELAY_W-1:0] HOLD_LEAD = HOLD_LEAD_VALUE[DELAY_W-1:0];

  // Counter and common marker time
  reg [PERIOD_W-1:0] dsk_count_q;
  reg [PERIOD_W-1:0] dsk_t_q;
  reg dsk_t_valid_q;

  // Per-lane placement
  reg [PHYS_LANES-1:0] dsk_placed_q;
  reg [PHYS_LANES-1:0] dsk_live_q;
  reg [PHYS_LANES-1:0] dsk_range_bad_q;
  reg [PHYS_LANES-1:0] dsk_was_aligned_q;
  reg [PHYS_LANES*DELAY_W-1:0] dsk_delay_q;
  reg [PHYS_LANES*DELAY_W-1:0] dsk_hold_q;

  // Restarts and events
  reg dsk_restart_q;
  reg [WAIT_W-1:0] dsk_wait_q;
  reg [MARKER_BEATS-1:0] dsk_marker_q;
  reg dsk_skew_error_q;
  reg dsk_lane_lost_q;

  wire [PHYS_LANES-1:0] dsk_framing_c;
  wire [PHYS_LANES-1:0] dsk_marker_ok_c;
  wire [PHYS_LANES-1:0] dsk_place_c;
  wire [PHYS_LANES-1:0] dsk_placed_c;
  wire [PHYS_LANES-1:0] dsk_aligned_c;
  wire [PHYS_LANES-1:0] dsk_holding_c;
  wire [PHYS_LANES-1:0] dsk_lost_c;
  wire [PHYS_LANES-1:0] dsk_hold_start_c;
  wire [PHYS_LANES-1:0] dsk_hold_c;
  wire dsk_set_c;
  wire dsk_t_known_c;
  wire [PERIOD_W-1:0] dsk_diff_c;
  wire dsk_in_range_c;
  wire dsk_last_lost_c;
  wire dsk_framing_aligned_c;
  wire dsk_wait_over_c;
  wire dsk_clear_c;
  wire dsk_first_c;

  // Per-lane terms. A lane loses lock at its marker check, made as the
  // marker leaves the bit shifter, while the words sent before that marker
  // are still in its delay line. So a lost lane stays placed until the
  // marker reaches the delay line output, and those words keep their lane.
  genvar lane;
  generate
    for (lane = 0; lane < PHYS_LANES; lane = lane + 1) begin : g_lane
      wire [DELAY_W-1:0] delay = dsk_delay_q[lane*DELAY_W+:DELAY_W];
      wire [DELAY_W-1:0] hold = dsk_hold_q[lane*DELAY_W+:DELAY_W];

      assign dsk_framing_c[lane] = aln_label[lane*LABEL_W+:LABEL_W] == FRAMING;
      assign dsk_hold_start_c[lane] = dsk_lost_c[lane] && !dsk_clear_c && delay > HOLD_LEAD;
      assign dsk_hold_c[lane] = dsk_hold_start_c[lane] || hold != {DELAY_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dsk_hold_q[lane*DELAY_W+:DELAY_W] <= {DELAY_W{1'b0}};
        end else if (dsk_clear_c) begin
          dsk_hold_q[lane*DELAY_W+:DELAY_W] <= {DELAY_W{1'b0}};
        end else if (dsk_hold_start_c[lane]) begin
          dsk_hold_q[lane*DELAY_W+:DELAY_W] <= delay - HOLD_LEAD - 1'b1;
        end else if (hold != {DELAY_W{1'b0}}) begin
          dsk_hold_q[lane*DELAY_W+:DELAY_W] <= hold - 1'b1;
        end
      end
    end
  endgenerate

  assign dsk_marker_ok_c = aln_marker & aln_locked & {PHYS_LANES{!dsk_restart_q}};
  assign dsk_aligned_c = aln_locked & dsk_live_q & ~dsk_range_bad_q;
  assign dsk_holding_c = aln_locked & dsk_placed_q & ~dsk_range_bad_q;
  assign dsk_lost_c = dsk_was_aligned_q & ~aln_locked;

  // T is taken from a framing-lane marker. Lanes whose marker comes in that
  // same cycle are placed against it at once.
  assign dsk_set_c = !dsk_t_valid_q && |(dsk_marker_ok_c & dsk_framing_c);
  assign dsk_t_known_c = dsk_t_valid_q || dsk_set_c;
  assign dsk_diff_c = dsk_t_valid_q ? dsk_t_q - dsk_count_q : SKEW_DELAY;
  assign dsk_in_range_c = dsk_diff_c <= MAX_DELAY;
  assign dsk_place_c = dsk_marker_ok_c & ~dsk_placed_q & {PHYS_LANES{dsk_t_known_c}};
  assign dsk_placed_c = aln_locked & (dsk_placed_q | dsk_place_c);

  // Restart causes
  assign dsk_last_lost_c = |dsk_lost_c && !(|dsk_holding_c) && !(|dsk_place_c && dsk_in_range_c);
  assign dsk_framing_aligned_c = |(dsk_aligned_c & dsk_framing_c);
  assign dsk_wait_over_c = !dsk_restart_q && !dsk_framing_aligned_c && dsk_wait_q == WAIT_LAST;
  assign dsk_clear_c = !rxs_cfg_valid || rxs_restart || dsk_last_lost_c || dsk_wait_over_c;

  // Sync beat 0 of every aligned lane reaches its output register when the
  // counter equals T - ALN_MARK_LAG + 1, so one cycle ahead T - count equals
  // the lag.
  assign dsk_first_c = !dsk_clear_c && dsk_t_known_c && dsk_diff_c == FIRST_LEAD;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_count_q <= {PERIOD_W{1'b0}};
    end else begin
      dsk_count_q <= dsk_count_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_t_valid_q <= 1'b0;
      dsk_t_q <= {PERIOD_W{1'b0}};
    end else if (dsk_clear_c) begin
      dsk_t_valid_q <= 1'b0;
      dsk_t_q <= {PERIOD_W{1'b0}};
    end else if (dsk_set_c) begin
      dsk_t_valid_q <= 1'b1;
      dsk_t_q <= dsk_count_q + SKEW_DELAY;
    end
  end

  // Placement. A lane counts as aligned one cycle after its delay is set,
  // because the delay line output follows the delay a cycle later.
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_placed_q <= {PHYS_LANES{1'b0}};
      dsk_live_q <= {PHYS_LANES{1'b0}};
      dsk_range_bad_q <= {PHYS_LANES{1'b0}};
      dsk_was_aligned_q <= {PHYS_LANES{1'b0}};
      dsk_delay_q <= {PHYS_LANES * DELAY_W{1'b0}};
    end else if (dsk_clear_c) begin
      dsk_placed_q <= {PHYS_LANES{1'b0}};
      dsk_live_q <= {PHYS_LANES{1'b0}};
      dsk_range_bad_q <= {PHYS_LANES{1'b0}};
      dsk_was_aligned_q <= {PHYS_LANES{1'b0}};
      dsk_delay_q <= {PHYS_LANES * DELAY_W{1'b0}};
    end else begin
      dsk_placed_q <= dsk_placed_c;
      dsk_live_q <= dsk_placed_q & aln_locked;
      dsk_was_aligned_q <= dsk_aligned_c;
      for (index = 0; index < PHYS_LANES; index = index + 1) begin
        if (dsk_place_c[index]) begin
          dsk_range_bad_q[index] <= !dsk_in_range_c;
          dsk_delay_q[index*DELAY_W+:DELAY_W] <= dsk_diff_c[DELAY_W-1:0];
        end else if (!dsk_placed_c[index] && !dsk_hold_c[index]) begin
          dsk_range_bad_q[index] <= 1'b0;
          dsk_delay_q[index*DELAY_W+:DELAY_W] <= {DELAY_W{1'b0}};
        end
      end
    end
  end

  // Restart pulse, held in reset and until the configuration arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_restart_q <= 1'b1;
    end else begin
      dsk_restart_q <= dsk_clear_c;
    end
  end

  // Cycles without an aligned framing lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_wait_q <= {WAIT_W{1'b0}};
    end else if (dsk_clear_c || dsk_restart_q || dsk_framing_aligned_c) begin
      dsk_wait_q <= {WAIT_W{1'b0}};
    end else begin
      dsk_wait_q <= dsk_wait_q + 1'b1;
    end
  end

  // Marker beats at the delay line outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_marker_q <= {MARKER_BEATS{1'b0}};
    end else begin
      dsk_marker_q <= {dsk_marker_q[MARKER_BEATS-2:0], dsk_first_c};
    end
  end

  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_skew_error_q <= 1'b0;
      dsk_lane_lost_q  <= 1'b0;
    end else begin
      dsk_skew_error_q <= !dsk_clear_c && |dsk_place_c && !dsk_in_range_c;
      dsk_lane_lost_q  <= |dsk_lost_c;
    end
  end

  assign dsk_restart = dsk_restart_q;
  assign dsk_delay = dsk_delay_q;
  assign dsk_aligned = dsk_aligned_c | dsk_hold_c;
  assign dsk_out_of_range = aln_locked & dsk_placed_q & dsk_range_bad_q;
  assign dsk_t_valid = dsk_t_valid_q;
  assign dsk_marker_first = dsk_marker_q[0];
  assign dsk_marker_beat = |dsk_marker_q;
  assign dsk_skew_error = dsk_skew_error_q;
  assign dsk_lane_lost = dsk_lane_lost_q;

endmodule
