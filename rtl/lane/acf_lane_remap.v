// Receive remap. The labels of the aligned lanes give one source per logical
// lane, and a crossbar takes each logical lane's word and flag from the delay
// line outputs. The framing lane's word is decoded by distance, and the write
// stage applies the framing rules and writes delivered beats into the FIFO.
module acf_lane_remap #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    aln_word,
    aln_err,
    aln_label,
    aln_good_marker,
    dsk_aligned,
    dsk_marker_beat,
    dsk_restart,
    rxs_erase,
    fifo_full,
    rmp_wr_en,
    rmp_wr_data,
    rmp_check_beat,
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

  // Delay line outputs and lane state
  input wire [PHY_W-1:0] aln_word;
  input wire [PHYS_LANES-1:0] aln_err;
  input wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  input wire [PHYS_LANES-1:0] aln_good_marker;
  input wire [PHYS_LANES-1:0] dsk_aligned;
  input wire dsk_marker_beat;
  input wire dsk_restart;
  input wire [DATA_LANES-1:0] rxs_erase;

  // FIFO write
  input wire fifo_full;
  output wire rmp_wr_en;
  output wire [FIFO_W-1:0] rmp_wr_data;

  // PRBS check and events
  output wire rmp_check_beat;
  output wire rmp_beat;
  output wire [ERASED_W-1:0] rmp_erased;
  output wire rmp_undecodable;
  output wire rmp_no_framing;
  output wire rmp_overflow;
  output wire rmp_conflict;
  output wire rmp_framing_lost;
  output wire rmp_framing_source;
  output wire rmp_framing_up;

  localparam integer WEIGHT_W = acf_lane_clog2(LANE_W + 1);
  localparam integer LEFT_W = acf_lane_clog2(UNDECODABLE_WINDOW + 1);
  localparam [LEFT_W-1:0] WINDOW = UNDECODABLE_WINDOW[LEFT_W-1:0];
  localparam [ERASED_W-1:0] ALL_ERASED = DATA_LANES[ERASED_W-1:0];
  localparam [WEIGHT_W-1:0] CORRECT = SYM_CORRECT[WEIGHT_W-1:0];
  localparam integer TREE_W = 1 << acf_lane_clog2(PHYS_LANES);
  localparam integer SEL_LANES = 1 << LANE_IDX_W;
  localparam integer PAD_LANES = SEL_LANES - PHYS_LANES;

  function [WEIGHT_W-1:0] rmp_weight;
    input [LANE_W-1:0] bits;
    integer b;
    begin
      rmp_weight = {WEIGHT_W{1'b0}};
      for (b = 0; b < LANE_W; b = b + 1) rmp_weight = rmp_weight + {{WEIGHT_W - 1{1'b0}}, bits[b]};
    end
  endfunction

  function rmp_near;
    input [LANE_W-1:0] word;
    input [LANE_W-1:0] symbol;
    begin
      rmp_near = rmp_weight(word ^ symbol) <= CORRECT;
    end
  endfunction

  function [ERASED_W-1:0] rmp_count;
    input [DATA_LANES-1:0] bits;
    integer b;
    begin
      rmp_count = {ERASED_W{1'b0}};
      for (b = 0; b < DATA_LANES; b = b + 1)
      rmp_count = rmp_count + {{ERASED_W - 1{1'b0}}, bits[b]};
    end
  endfunction

  // The pair (any, shared) combines as a balanced tree, so the check stays
  // a few gates deep at PHYS_LANES inputs.
  function [1:0] rmp_onehot;
    input [PHYS_LANES-1:0] bits;
    reg [TREE_W-1:0] any;
    reg [TREE_W-1:0] shared;
    integer width;
    integer i;
    begin
      any = {TREE_W{1'b0}};
      shared = {TREE_W{1'b0}};
      any[PHYS_LANES-1:0] = bits;
      for (width = TREE_W >> 1; width > 0; width = width >> 1) begin
        for (i = 0; i < width; i = i + 1) begin
          shared[i] = shared[2*i] | shared[2*i+1] | (any[2*i] & any[2*i+1]);
          any[i] = any[2*i] | any[2*i+1];
        end
      end
      rmp_onehot = {shared[0], any[0]};
    end
  endfunction

  function [LANE_IDX_W-1:0] rmp_encode;
    input [PHYS_LANES-1:0] bits;
    integer p;
    begin
      rmp_encode = {LANE_IDX_W{1'b0}};
      for (p = 0; p < PHYS_LANES; p = p + 1) begin
        if (bits[p]) rmp_encode = rmp_encode | p[LANE_IDX_W-1:0];
      end
    end
  endfunction

  // Source selects
  reg [LOGICAL_LANES*PHYS_LANES-1:0] rmp_match_q;
  reg [LOGICAL_LANES*LANE_IDX_W-1:0] rmp_sel_q;
  reg [LOGICAL_LANES-1:0] rmp_sel_valid_q;
  reg [LOGICAL_LANES-1:0] rmp_shared_q;
  reg rmp_conflict_q;

  // Crossbar stage
  reg [LOGICAL_LANES*LANE_W-1:0] rmp_word_s1;
  reg [DATA_LANES-1:0] rmp_err_s1;
  reg [LOGICAL_LANES-1:0] rmp_src_s1;
  reg rmp_marker_s1;

  // Decode stage
  reg [BEAT_W-1:0] rmp_data_s2;
  reg [DATA_LANES-1:0] rmp_erase_s2;
  reg rmp_fsrc_s2;
  reg rmp_marker_s2;
  reg rmp_quiet_s2;
  reg rmp_cont_s2;
  reg rmp_soc_s2;
  reg rmp_bad_s2;

  // Write stage and delivery state
  reg rmp_wr_q;
  reg [FIFO_W-1:0] rmp_wr_data_q;
  reg [ERASED_W-1:0] rmp_wr_erased_q;
  reg rmp_open_q;
  reg rmp_stop_q;
  reg [LEFT_W-1:0] rmp_left_q;

  // Events
  reg rmp_check_q;
  reg rmp_beat_q;
  reg [ERASED_W-1:0] rmp_erased_q;
  reg rmp_undecodable_q;
  reg rmp_no_framing_q;
  reg rmp_overflow_q;
  reg rmp_fsrc_q;
  reg rmp_framing_lost_q;
  reg rmp_framing_up_q;

  wire [LOGICAL_LANES*PHYS_LANES-1:0] rmp_match_c;
  wire [LOGICAL_LANES*LANE_IDX_W-1:0] rmp_sel_c;
  wire [LOGICAL_LANES-1:0] rmp_any_c;
  wire [LOGICAL_LANES-1:0] rmp_shared_c;
  wire [LANE_IDX_W-1:0] rmp_fsel_c;
  wire rmp_fgood_c;
  wire [LANE_W-1:0] rmp_fword_c;
  wire rmp_train_c;
  wire rmp_idle_c;
  wire rmp_data_c;
  wire rmp_soc_c;

  // Lane vectors padded to every select value
  wire [SEL_LANES*LANE_W-1:0] rmp_word_pad_c;
  wire [SEL_LANES-1:0] rmp_err_pad_c;
  wire [SEL_LANES-1:0] rmp_aligned_pad_c;
  wire [SEL_LANES-1:0] rmp_good_pad_c;

  assign rmp_word_pad_c = {{PAD_LANES * LANE_W{1'b0}}, aln_word};
  assign rmp_err_pad_c = {{PAD_LANES{1'b0}}, aln_err};
  assign rmp_aligned_pad_c = {{PAD_LANES{1'b0}}, dsk_aligned};
  assign rmp_good_pad_c = {{PAD_LANES{1'b0}}, aln_good_marker};

  // Match
  genvar lane;
  genvar phys;
  generate
    for (lane = 0; lane < LOGICAL_LANES; lane = lane + 1) begin : g_match
      for (phys = 0; phys < PHYS_LANES; phys = phys + 1) begin : g_phys
        assign rmp_match_c[lane*PHYS_LANES+phys] = dsk_aligned[phys] &&
            aln_label[phys*LABEL_W+:LABEL_W] == lane;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmp_match_q <= {LOGICAL_LANES * PHYS_LANES{1'b0}};
    end else begin
      rmp_match_q <= rmp_match_c;
    end
  end

  // One-hot check and encode
  generate
    for (lane = 0; lane < LOGICAL_LANES; lane = lane + 1) begin : g_pick
      assign {rmp_shared_c[lane], rmp_any_c[lane]} = rmp_onehot(
          rmp_match_q[lane*PHYS_LANES+:PHYS_LANES]
      );
      assign rmp_sel_c[lane*LANE_IDX_W+:LANE_IDX_W] = rmp_encode(
          rmp_match_q[lane*PHYS_LANES+:PHYS_LANES]
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmp_sel_q <= {LOGICAL_LANES * LANE_IDX_W{1'b0}};
      rmp_sel_valid_q <= {LOGICAL_LANES{1'b0}};
      rmp_shared_q <= {LOGICAL_LANES{1'b0}};
      rmp_conflict_q <= 1'b0;
    end else begin
      rmp_sel_q <= rmp_sel_c;
      rmp_sel_valid_q <= rmp_any_c & ~rmp_shared_c;
      rmp_shared_q <= rmp_shared_c;
      rmp_conflict_q <= |(rmp_shared_c & ~rmp_shared_q);
    end
  end

  // Crossbar
  generate
    for (lane = 0; lane < LOGICAL_LANES; lane = lane + 1) begin : g_cross
      wire [LANE_IDX_W-1:0] sel = rmp_sel_q[lane*LANE_IDX_W+:LANE_IDX_W];
      always @(posedge clk) begin
        rmp_word_s1[lane*LANE_W+:LANE_W] <= rmp_word_pad_c[sel*LANE_W+:LANE_W];
      end
      if (lane < DATA_LANES) begin : g_flag
        always @(posedge clk) begin
          rmp_err_s1[lane] <= rmp_err_pad_c[sel];
        end
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rmp_src_s1[lane] <= 1'b0;
        end else begin
          rmp_src_s1[lane] <= rmp_sel_valid_q[lane] && rmp_aligned_pad_c[sel] && !dsk_restart;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmp_marker_s1 <= 1'b0;
    end else begin
      rmp_marker_s1 <= dsk_marker_beat;
    end
  end

  // Framing decode and erasures
  assign rmp_fword_c = rmp_word_s1[FRAMING_LABEL*LANE_W+:LANE_W];
  assign rmp_train_c = rmp_near(rmp_fword_c, SYM_TRAIN);
  assign rmp_idle_c  = rmp_near(rmp_fword_c, SYM_IDLE);
  assign rmp_data_c  = rmp_near(rmp_fword_c, SYM_DATA);
  assign rmp_soc_c   = rmp_near(rmp_fword_c, SYM_DATA_SOC);

  always @(posedge clk) begin
    rmp_data_s2  <= rmp_word_s1[BEAT_W-1:0];
    rmp_erase_s2 <= ~rmp_src_s1[DATA_LANES-1:0] | rmp_err_s1[DATA_LANES-1:0] | rxs_erase;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmp_fsrc_s2 <= 1'b0;
      rmp_marker_s2 <= 1'b0;
      rmp_quiet_s2 <= 1'b0;
      rmp_cont_s2 <= 1'b0;
      rmp_soc_s2 <= 1'b0;
      rmp_bad_s2 <= 1'b0;
    end else begin
      rmp_fsrc_s2 <= rmp_src_s1[FRAMING_LABEL] && !dsk_restart;
      rmp_marker_s2 <= rmp_marker_s1;
      rmp_quiet_s2 <= rmp_train_c || rmp_idle_c;
      rmp_cont_s2 <= rmp_data_c;
      rmp_soc_s2 <= rmp_soc_c;
      rmp_bad_s2 <= !(rmp_train_c || rmp_idle_c || rmp_data_c || rmp_soc_c);
    end
  end

  // Framing rules
  wire rmp_drop_c;
  wire rmp_up_c;
  wire rmp_symbol_c;
  wire rmp_undecodable_c;
  wire rmp_second_c;
  wire rmp_open_c;
  wire rmp_deliver_c;
  wire rmp_open_next_c;
  wire rmp_stop_next_c;
  wire rmp_marker_end_c;
  reg  rmp_good_since_q;

  // The FIFO's full flag is a register that does not yet count the write
  // of this cycle, so the write stage holds the request and the FIFO
  // write is that request gated by the flag in the same cycle.
  assign rmp_drop_c = rmp_wr_q && fifo_full;

  assign rmp_fsel_c = rmp_sel_q[FRAMING_LABEL*LANE_IDX_W+:LANE_IDX_W];
  assign rmp_fgood_c = rmp_sel_valid_q[FRAMING_LABEL] && rmp_aligned_pad_c[rmp_fsel_c] &&
      rmp_good_pad_c[rmp_fsel_c];

  assign rmp_up_c = rmp_fsrc_s2 && !rmp_stop_q && !dsk_restart;
  assign rmp_symbol_c = rmp_up_c && !rmp_marker_s2;
  assign rmp_undecodable_c = rmp_symbol_c && rmp_bad_s2;
  assign rmp_second_c = rmp_undecodable_c && rmp_left_q != {LEFT_W{1'b0}};
  assign rmp_open_c = rmp_open_q && !rmp_drop_c;
  assign rmp_deliver_c = rmp_symbol_c && !rmp_second_c &&
      (rmp_soc_s2 || (rmp_open_c && (rmp_cont_s2 || rmp_bad_s2)));
  assign rmp_open_next_c = rmp_up_c && !rmp_second_c && (rmp_open_c || (rmp_symbol_c && rmp_soc_s2));
  // A stop ends at the marker whose check was good, when that marker passes
  // the write stage, so the beats sent before it stay stopped. Its check
  // comes ALN_MARK_LAG cycles after its sync beat leaves the shifter, before
  // its last beat reaches this stage, and the flag is cleared there.
  assign rmp_marker_end_c = rmp_marker_s2 && !rmp_marker_s1;
  assign rmp_stop_next_c = !dsk_restart && rmp_fsrc_s2 &&
      (rmp_second_c || (rmp_stop_q && !(rmp_marker_s2 && (rmp_good_since_q || rmp_fgood_c))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmp_wr_q <= 1'b0;
      rmp_open_q <= 1'b0;
      rmp_stop_q <= 1'b0;
      rmp_good_since_q <= 1'b0;
      rmp_left_q <= {LEFT_W{1'b0}};
    end else begin
      rmp_wr_q <= rmp_deliver_c;
      rmp_open_q <= rmp_open_next_c;
      rmp_stop_q <= rmp_stop_next_c;
      rmp_good_since_q <= (rmp_good_since_q || rmp_fgood_c) && !rmp_marker_end_c;
      if (dsk_restart) begin
        rmp_left_q <= {LEFT_W{1'b0}};
      end else if (rmp_undecodable_c) begin
        rmp_left_q <= WINDOW;
      end else if (!rmp_marker_s2 && rmp_left_q != {LEFT_W{1'b0}}) begin
        rmp_left_q <= rmp_left_q - 1'b1;
      end
    end
  end

  // An undecodable symbol gives a start of word with every symbol erased
  always @(posedge clk) begin
    rmp_wr_data_q[FIFO_SOC] <= rmp_soc_s2 || rmp_bad_s2;
    rmp_wr_data_q[FIFO_ERASE_LO+:DATA_LANES] <= rmp_bad_s2 ? {DATA_LANES{1'b1}} : rmp_erase_s2;
    rmp_wr_data_q[FIFO_DATA_LO+:BEAT_W] <= rmp_data_s2;
    rmp_wr_erased_q <= rmp_bad_s2 ? ALL_ERASED : rmp_count(rmp_erase_s2);
  end

  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmp_check_q <= 1'b0;
      rmp_beat_q <= 1'b0;
      rmp_erased_q <= {ERASED_W{1'b0}};
      rmp_undecodable_q <= 1'b0;
      rmp_no_framing_q <= 1'b1;
      rmp_overflow_q <= 1'b0;
      rmp_fsrc_q <= 1'b0;
      rmp_framing_lost_q <= 1'b0;
      rmp_framing_up_q <= 1'b0;
    end else begin
      rmp_check_q <= rmp_symbol_c && rmp_quiet_s2;
      rmp_beat_q <= rmp_wr_en;
      rmp_erased_q <= rmp_wr_en ? rmp_wr_erased_q : {ERASED_W{1'b0}};
      rmp_undecodable_q <= rmp_undecodable_c;
      rmp_no_framing_q <= !rmp_fsrc_s2;
      rmp_overflow_q <= rmp_drop_c;
      rmp_fsrc_q <= rmp_fsrc_s2;
      rmp_framing_lost_q <= rmp_fsrc_q && !rmp_fsrc_s2;
      rmp_framing_up_q <= rmp_fsrc_s2 && !rmp_stop_next_c;
    end
  end

  assign rmp_wr_en = rmp_wr_q && !fifo_full;
  assign rmp_wr_data = rmp_wr_data_q;
  assign rmp_check_beat = rmp_check_q;
  assign rmp_beat = rmp_beat_q;
  assign rmp_erased = rmp_erased_q;
  assign rmp_undecodable = rmp_undecodable_q;
  assign rmp_no_framing = rmp_no_framing_q;
  assign rmp_overflow = rmp_overflow_q;
  assign rmp_conflict = rmp_conflict_q;
  assign rmp_framing_lost = rmp_framing_lost_q;
  assign rmp_framing_source = rmp_fsrc_q;
  assign rmp_framing_up = rmp_framing_up_q;

endmodule
