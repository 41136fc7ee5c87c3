// Assertions bound into every acf_lane_remap instance
module acf_lane_remap_chk #(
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
  input logic clk;
  input logic rst_n;
  input logic [PHY_W-1:0] aln_word;
  input logic [PHYS_LANES-1:0] aln_err;
  input logic [PHYS_LANES*LABEL_W-1:0] aln_label;
  input logic [PHYS_LANES-1:0] aln_good_marker;
  input logic [PHYS_LANES-1:0] dsk_aligned;
  input logic dsk_marker_beat;
  input logic dsk_restart;
  input logic [DATA_LANES-1:0] rxs_erase;
  input logic fifo_full;
  input logic rmp_wr_en;
  input logic [FIFO_W-1:0] rmp_wr_data;
  input logic rmp_check_beat;
  input logic rmp_beat;
  input logic [ERASED_W-1:0] rmp_erased;
  input logic rmp_undecodable;
  input logic rmp_no_framing;
  input logic rmp_overflow;
  input logic rmp_conflict;
  input logic rmp_framing_lost;
  input logic rmp_framing_source;
  input logic rmp_framing_up;

  // A beat at the delay line outputs reaches the FIFO write WRITE_LAG
  // cycles later, and its source comes from the labels SELECT_LAG cycles
  // before it. The checks below run on the clock edge and their results are
  // asserted a cycle later.
  localparam int WRITE_LAG = 3;
  localparam int SELECT_LAG = 2;
  localparam int HISTORY = WRITE_LAG + SELECT_LAG + 1;
  localparam int NONE = -1;
  localparam int SHARED = -2;

  // Inputs of the cycles before, index 1 the last one, and the one aligned
  // lane that held each label (NONE or SHARED otherwise)
  logic [PHY_W-1:0] word_before[1:HISTORY-1];
  logic [PHYS_LANES-1:0] err_before[1:HISTORY-1];
  logic [PHYS_LANES-1:0] aligned_before[1:HISTORY-1];
  logic restart_before[1:HISTORY-1];
  int owner_before[1:HISTORY-1][LOGICAL_LANES];
  int owner_now[LOGICAL_LANES];
  int filled;

  always_comb begin
    for (int l = 0; l < LOGICAL_LANES; l++) owner_now[l] = NONE;
    for (int p = 0; p < PHYS_LANES; p++) begin
      int label;
      label = int'(aln_label[p*LABEL_W+:LABEL_W]);
      if (dsk_aligned[p] && label < LOGICAL_LANES)
        owner_now[label] = owner_now[label] == NONE ? p : SHARED;
    end
  end

  function automatic bit near(input logic [LANE_W-1:0] word, input logic [LANE_W-1:0] symbol);
    return $countones(word ^ symbol) <= SYM_CORRECT;
  endfunction

  logic write_ok;
  logic check_ok;
  logic conflict_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
      write_ok <= 1'b1;
      check_ok <= 1'b1;
      conflict_ok <= 1'b1;
      for (int i = 1; i < HISTORY; i++) begin
        aligned_before[i] <= '0;
        for (int l = 0; l < LOGICAL_LANES; l++) owner_before[i][l] <= NONE;
      end
    end else begin
      bit ok;
      bit conflict;
      int p;
      if (filled < HISTORY) filled <= filled + 1;

      // Every delivered symbol without erasure is the word of the one aligned
      // lane that held its label, so a label with two holders is erased
      ok = 1'b1;
      if (rmp_wr_en && filled >= HISTORY) begin
        for (int l = 0; l < DATA_LANES; l++) begin
          p = owner_before[WRITE_LAG+SELECT_LAG][l];
          if (!rmp_wr_data[FIFO_ERASE_LO+l]) begin
            if (p < 0 || restart_before[WRITE_LAG]) ok = 1'b0;
            else if (!aligned_before[WRITE_LAG][p] || err_before[WRITE_LAG][p]) ok = 1'b0;
            else if (rmp_wr_data[FIFO_DATA_LO+l*LANE_W+:LANE_W] !=
                     word_before[WRITE_LAG][p*LANE_W+:LANE_W])
              ok = 1'b0;
          end
        end
      end
      write_ok <= ok;

      // The check beat describes the framing word RMP_CHECK_LAG cycles back
      ok = 1'b1;
      if (rmp_check_beat && filled >= HISTORY) begin
        p = owner_before[RMP_CHECK_LAG+SELECT_LAG][FRAMING_LABEL];
        if (p < 0 || !aligned_before[RMP_CHECK_LAG][p]) ok = 1'b0;
        else if (!near(
                word_before[RMP_CHECK_LAG][p*LANE_W+:LANE_W], SYM_TRAIN
            ) && !near(
                word_before[RMP_CHECK_LAG][p*LANE_W+:LANE_W], SYM_IDLE
            ))
          ok = 1'b0;
      end
      check_ok <= ok;

      // A conflict is reported when a label gets its second holder
      conflict = 1'b0;
      for (int l = 0; l < LOGICAL_LANES; l++) begin
        if (owner_before[SELECT_LAG][l] == SHARED && owner_before[SELECT_LAG+1][l] != SHARED)
          conflict = 1'b1;
      end
      conflict_ok <= rmp_conflict == conflict;

      word_before[1] <= aln_word;
      err_before[1] <= aln_err;
      aligned_before[1] <= dsk_aligned;
      restart_before[1] <= dsk_restart;
      owner_before[1] <= owner_now;
      for (int i = 2; i < HISTORY; i++) begin
        word_before[i] <= word_before[i-1];
        err_before[i] <= err_before[i-1];
        aligned_before[i] <= aligned_before[i-1];
        restart_before[i] <= restart_before[i-1];
        owner_before[i] <= owner_before[i-1];
      end
    end
  end

  a_symbol_from_holder :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);

  a_check_beat_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) check_ok);

  a_conflict_when_new :
  assert property (@(posedge clk) disable iff (!rst_n) conflict_ok);

  // The ERASE register reaches the decode stage a cycle after the beat
  logic [DATA_LANES-1:0] erase_before[1:2];

  always_ff @(posedge clk) begin
    erase_before[1] <= rxs_erase;
    erase_before[2] <= erase_before[1];
  end

  a_erase_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmp_wr_en && filled >= HISTORY |->
      (rmp_wr_data[FIFO_ERASE_LO+:DATA_LANES] & erase_before[2]) == erase_before[2]);

  // FIFO write
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_wr_en |-> !fifo_full);

  a_no_write_without_framing :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_wr_en |-> rmp_framing_up);

  // After a break the first beat delivered starts a word. A restart breaks
  // delivery from the next write, an overflow from the write in the cycle it
  // is reported.
  logic closed;
  logic closed_now;

  assign closed_now = closed || rmp_overflow || !rmp_framing_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closed <= 1'b1;
    else closed <= dsk_restart || (closed_now && !(rmp_wr_en && rmp_wr_data[FIFO_SOC]));
  end

  a_break_then_soc :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmp_wr_en && closed_now |-> rmp_wr_data[FIFO_SOC]);

  // Events
  a_beat_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_beat == $past(rmp_wr_en));

  a_erased_count :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_beat |-> int'(rmp_erased) == $countones(
      $past(rmp_wr_data[FIFO_ERASE_LO+:DATA_LANES])
  ));

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_overflow |-> $past(fifo_full));

  a_no_framing :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_no_framing == !rmp_framing_source);

  a_framing_up_needs_source :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_framing_up |-> rmp_framing_source);

  a_framing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) rmp_framing_lost == ($past(
      rmp_framing_source
  ) && !rmp_framing_source));

  c_undecodable_delivered :
  cover property (@(posedge clk) disable iff (!rst_n)
    rmp_wr_en && rmp_wr_data[FIFO_SOC] && &rmp_wr_data[FIFO_ERASE_LO+:DATA_LANES]);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) rmp_overflow);

  c_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) rmp_conflict);

endmodule

bind acf_lane_remap acf_lane_remap_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_remap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .aln_word(aln_word),
    .aln_err(aln_err),
    .aln_label(aln_label),
    .aln_good_marker(aln_good_marker),
    .dsk_aligned(dsk_aligned),
    .dsk_marker_beat(dsk_marker_beat),
    .dsk_restart(dsk_restart),
    .rxs_erase(rxs_erase),
    .fifo_full(fifo_full),
    .rmp_wr_en(rmp_wr_en),
    .rmp_wr_data(rmp_wr_data),
    .rmp_check_beat(rmp_check_beat),
    .rmp_beat(rmp_beat),
    .rmp_erased(rmp_erased),
    .rmp_undecodable(rmp_undecodable),
    .rmp_no_framing(rmp_no_framing),
    .rmp_overflow(rmp_overflow),
    .rmp_conflict(rmp_conflict),
    .rmp_framing_lost(rmp_framing_lost),
    .rmp_framing_source(rmp_framing_source),
    .rmp_framing_up(rmp_framing_up)
);
