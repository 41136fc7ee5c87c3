// Assertions bound into every acf_lane_tx instance
module acf_lane_tx_chk #(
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
    phy_tx_data,
    tx_beat_q,
    tx_label_q,
    tx_sel_q
);

  `include "acf_lane_defs.vh"

  localparam int SEL_W = acf_lane_clog2(SPARE_LANES + 1);

  input logic clk;
  input logic rst_n;
  input logic tx_in_valid;
  input logic tx_in_ready;
  input logic tx_in_soc;
  input logic [BEAT_W-1:0] tx_in_data;
  input logic reg_tx_active;
  input logic [REPAIR_W-1:0] reg_repair;
  input logic tx_pending;
  input logic tx_mode;
  input logic [PHY_W-1:0] phy_tx_data;
  input logic [PERIOD_W-1:0] tx_beat_q;
  input logic [PHYS_LANES*LABEL_W-1:0] tx_label_q;
  input logic [PHYS_LANES*SEL_W-1:0] tx_sel_q;

  // Position of the beat on the line in this cycle, and of a beat taken now
  logic [PERIOD_W-1:0] line_beat;
  logic [PERIOD_W-1:0] take_beat;
  logic take;

  assign line_beat = tx_beat_q - 1'b1;
  assign take_beat = tx_beat_q + 1'b1;
  assign take = tx_in_valid && tx_in_ready;

  // The line register holds its reset value in the first cycle after reset
  logic line_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_live <= 1'b0;
    else line_live <= 1'b1;
  end

  // Beats taken one and two cycles ago
  logic take_d1;
  logic take_d2;
  logic soc_d1;
  logic soc_d2;
  logic [BEAT_W-1:0] data_d1;
  logic [BEAT_W-1:0] data_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_d1 <= 1'b0;
      take_d2 <= 1'b0;
    end else begin
      take_d1 <= take;
      take_d2 <= take_d1;
    end
  end

  always_ff @(posedge clk) begin
    soc_d1  <= tx_in_soc;
    soc_d2  <= soc_d1;
    data_d1 <= tx_in_data;
    data_d2 <= data_d1;
  end

  // Reset and intake
  a_line_zero_in_reset :
  assert property (@(posedge clk) !rst_n |-> phy_tx_data == '0);

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tx_in_ready);

  a_ready_low_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n ##1 rst_n |-> !tx_in_ready);

  a_ready_not_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) tx_in_ready |-> take_beat >= MARKER_BEATS);

  a_ready_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) tx_in_ready |-> tx_mode);

  // Mode changes only with marker beat 0 on the line
  a_mode_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n) line_live && $changed(
      tx_mode
  ) |-> line_beat == 0);

  a_not_pending_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_pending |-> reg_tx_active == tx_mode);

  // Each label is held by exactly one physical lane
  genvar label;
  generate
    for (label = 0; label < PHYS_LANES; label++) begin : g_label
      logic [PHYS_LANES-1:0] holders;

      always_comb begin
        for (int lane = 0; lane < PHYS_LANES; lane++)
        holders[lane] = tx_label_q[lane*LABEL_W+:LABEL_W] == LABEL_W'(label);
      end

      a_one_holder :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot(holders));
    end
  endgenerate

  // Line words: markers, and a taken beat exactly two cycles later
  logic framing_seen;
  logic [LANE_W-1:0] framing_word;

  always_comb begin
    framing_seen = 1'b0;
    framing_word = '0;
    for (int lane = 0; lane < PHYS_LANES; lane++) begin
      if (tx_label_q[lane*LABEL_W+:LABEL_W] == LABEL_W'(FRAMING_LABEL)) begin
        framing_seen = 1'b1;
        framing_word = phy_tx_data[lane*LANE_W+:LANE_W];
      end
    end
  end

  a_framing_present :
  assert property (@(posedge clk) disable iff (!rst_n) line_live |-> framing_seen);

  a_taken_beat_framed :
  assert property (@(posedge clk) disable iff (!rst_n) line_live &&
    take_d2 |-> framing_word == (soc_d2 ? SYM_DATA_SOC : SYM_DATA));

  a_data_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n) line_live &&
    line_beat >= MARKER_BEATS && (framing_word == SYM_DATA || framing_word == SYM_DATA_SOC) |->
      take_d2);

  a_symbol_outside_marker :
  assert property (@(posedge clk) disable iff (!rst_n) line_live &&
    line_beat >= MARKER_BEATS |-> framing_word inside {SYM_TRAIN, SYM_IDLE, SYM_DATA, SYM_DATA_SOC});

  a_train_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) line_live &&
    line_beat >= MARKER_BEATS && !tx_mode |-> framing_word == SYM_TRAIN);

  genvar lane;
  generate
    for (lane = 0; lane < PHYS_LANES; lane++) begin : g_lane
      logic [LABEL_W-1:0] own_label;
      logic [SEL_W-1:0] sel;
      logic [LANE_W-1:0] word;
      logic [LABEL_WORD_W-1:0] label_word;

      assign own_label = tx_label_q[lane*LABEL_W+:LABEL_W];
      assign sel = tx_sel_q[lane*SEL_W+:SEL_W];
      assign word = phy_tx_data[lane*LANE_W+:LANE_W];
      assign label_word = {~(^own_label), ^own_label, own_label, ~own_label, own_label};

      a_sync_low :
      assert property (@(posedge clk) disable iff (!rst_n) line_live &&
        line_beat == 0 |-> word == SYNC_WORD[LANE_W-1:0]);

      a_sync_high :
      assert property (@(posedge clk) disable iff (!rst_n) line_live &&
        line_beat == 1 |-> word == SYNC_WORD[SYNC_W-1:LANE_W]);

      a_label_low :
      assert property (@(posedge clk) disable iff (!rst_n) line_live &&
        line_beat == 2 |-> word == label_word[LANE_W-1:0]);

      a_label_high :
      assert property (@(posedge clk) disable iff (!rst_n) line_live &&
        line_beat == 3 |-> word == label_word[LABEL_WORD_W-1:LANE_W]);

      a_select_matches_label :
      assert property (@(posedge clk) disable iff (!rst_n)
        own_label < LOGICAL_LANES |-> int'(own_label) + int'(sel) == lane);

      a_taken_symbol :
      assert property (@(posedge clk) disable iff (!rst_n) line_live &&
        take_d2 && own_label < DATA_LANES |-> word == data_d2[own_label*LANE_W+:LANE_W]);
    end
  endgenerate

  c_take_before_marker :
  cover property (@(posedge clk) disable iff (!rst_n) take && take_beat == AM_PERIOD - 1);

  c_pending_marker :
  cover property (@(posedge clk) disable iff (!rst_n) tx_pending ##1 !tx_pending);

endmodule

bind acf_lane_tx acf_lane_tx_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_in_valid(tx_in_valid),
    .tx_in_ready(tx_in_ready),
    .tx_in_soc(tx_in_soc),
    .tx_in_data(tx_in_data),
    .reg_tx_active(reg_tx_active),
    .reg_repair(reg_repair),
    .tx_pending(tx_pending),
    .tx_mode(tx_mode),
    .phy_tx_data(phy_tx_data),
    .tx_beat_q(tx_beat_q),
    .tx_label_q(tx_label_q),
    .tx_sel_q(tx_sel_q)
);
