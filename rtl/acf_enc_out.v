// Encoder output stage. Each word end books its start cycle in a table
// indexed by the low bits of the timebase. When the timebase reaches a booked
// slot, the sequencer reads the word's rows from the buffer one per cycle,
// and the last two beats of a complete word take the parity and pad lanes
// from the tail register on the way out.
module acf_enc_out #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1
) (
    clk,
    rst_n,
    ing_ts_now,
    frm_row_wr_s1,
    frm_row_addr_s1,
    frm_row_data_s1,
    frm_sched_valid_s1,
    frm_sched_start_s1,
    frm_sched_beats_s1,
    frm_sched_row_s1,
    frm_sched_cut_s1,
    par_tail_data,
    par_tail_mask,
    enc_out_valid,
    enc_out_soc,
    enc_out_data,
    enc_out_cut
);

  `include "acf_defs.vh"
  localparam integer ENC_ROW_W = acf_clog2(ENC_ROWS);
  localparam integer TAIL_LANES = 2 * LANES;

  // A booking waits at most ENC_LATENCY - 3 cycles, so one slot per row
  // never wraps onto a live entry.
  localparam integer SLOT_COUNT = ENC_ROWS;
  localparam integer ENC_SLOT_W = ENC_ROW_W;

  input wire clk;
  input wire rst_n;
  // The start table reads only the low bits of the timebase
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TS_W-1:0] ing_ts_now;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer write
  input wire frm_row_wr_s1;
  input wire [ENC_ROW_W-1:0] frm_row_addr_s1;
  input wire [DATA_W-1:0] frm_row_data_s1;

  // Word schedule
  input wire frm_sched_valid_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TS_W-1:0] frm_sched_start_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BEAT_W-1:0] frm_sched_beats_s1;
  input wire [ENC_ROW_W-1:0] frm_sched_row_s1;
  input wire frm_sched_cut_s1;

  // Tail of the word now leaving
  input wire [TAIL_LANES*SYM_W-1:0] par_tail_data;
  input wire [TAIL_LANES-1:0] par_tail_mask;

  // Transmit output
  output wire enc_out_valid;
  output wire enc_out_soc;
  output wire [DATA_W-1:0] enc_out_data;
  output wire enc_out_cut;

  localparam [BEAT_W-1:0] ONE_BEAT = 1;
  localparam [ENC_ROW_W-1:0] ONE_ROW = 1;

  // Start table
  reg [SLOT_COUNT-1:0] out_slot_valid;
  reg [BEAT_W*SLOT_COUNT-1:0] out_slot_beats;
  reg [ENC_ROW_W*SLOT_COUNT-1:0] out_slot_row;
  reg [SLOT_COUNT-1:0] out_slot_cut;

  wire [ENC_SLOT_W-1:0] now_slot;
  wire [ENC_SLOT_W-1:0] book_slot;
  wire out_hit;

  assign now_slot  = ing_ts_now[ENC_SLOT_W-1:0];
  assign book_slot = frm_sched_start_s1[ENC_SLOT_W-1:0];
  assign out_hit   = out_slot_valid[now_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_slot_valid <= {SLOT_COUNT{1'b0}};
    end else begin
      if (out_hit) out_slot_valid[now_slot] <= 1'b0;
      if (frm_sched_valid_s1) out_slot_valid[book_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (frm_sched_valid_s1) begin
      out_slot_beats[book_slot*BEAT_W+:BEAT_W] <= frm_sched_beats_s1;
      out_slot_row[book_slot*ENC_ROW_W+:ENC_ROW_W] <= frm_sched_row_s1;
      out_slot_cut[book_slot] <= frm_sched_cut_s1;
    end
  end

  // Read sequencer
  reg seq_busy;
  reg [BEAT_W-1:0] seq_beat;
  reg [BEAT_W-1:0] seq_beats;
  reg [ENC_ROW_W-1:0] seq_row;
  reg seq_cut;

  wire rd_go;
  wire [BEAT_W-1:0] rd_beat;
  wire [BEAT_W-1:0] rd_beats;
  wire [ENC_ROW_W-1:0] rd_row;
  wire rd_cut;

  assign rd_go = out_hit || seq_busy;
  assign rd_beat = out_hit ? {BEAT_W{1'b0}} : seq_beat;
  assign rd_beats = out_hit ? out_slot_beats[now_slot*BEAT_W+:BEAT_W] : seq_beats;
  assign rd_row = out_hit ? out_slot_row[now_slot*ENC_ROW_W+:ENC_ROW_W] : seq_row;
  assign rd_cut = out_hit ? out_slot_cut[now_slot] : seq_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy  <= 1'b0;
      seq_beat  <= {BEAT_W{1'b0}};
      seq_beats <= {BEAT_W{1'b0}};
      seq_row   <= {ENC_ROW_W{1'b0}};
      seq_cut   <= 1'b0;
    end else if (rd_go) begin
      seq_busy  <= (rd_beat + ONE_BEAT) != rd_beats;
      seq_beat  <= rd_beat + ONE_BEAT;
      seq_beats <= rd_beats;
      seq_row   <= rd_row + ONE_ROW;
      seq_cut   <= rd_cut;
    end
  end

  // Output buffer
  wire [DATA_W-1:0] rd_data;

  acf_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (ENC_ROWS),
      .ADDR_W(ENC_ROW_W)
  ) u_buffer (
      .clk(clk),
      .wr_en(frm_row_wr_s1),
      .wr_addr(frm_row_addr_s1),
      .wr_data(frm_row_data_s1),
      .rd_en(rd_go),
      .rd_addr(rd_row),
      .rd_data(rd_data)
  );

  // Beat tags while the row is read
  reg tag_valid;
  reg tag_first;
  reg tag_cut;
  reg tag_last;
  reg tag_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tag_first <= 1'b0;
      tag_cut <= 1'b0;
      tag_last <= 1'b0;
      tag_second <= 1'b0;
    end else begin
      tag_valid <= rd_go;
      tag_first <= rd_go && (rd_beat == {BEAT_W{1'b0}});
      tag_cut <= rd_go && rd_cut;
      tag_last <= rd_go && !rd_cut && (rd_beat + ONE_BEAT == rd_beats);
      tag_second <= rd_go && !rd_cut && (rd_beat + ONE_BEAT + ONE_BEAT == rd_beats);
    end
  end

  // Merge parity and pad lanes
  reg [DATA_W-1:0] merged;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (tag_last && par_tail_mask[LANES-1-lane])
        merged[lane*SYM_W+:SYM_W] = par_tail_data[(LANES-1-lane)*SYM_W+:SYM_W];
      else if (tag_second && par_tail_mask[TAIL_LANES-1-lane])
        merged[lane*SYM_W+:SYM_W] = par_tail_data[(TAIL_LANES-1-lane)*SYM_W+:SYM_W];
      else merged[lane*SYM_W+:SYM_W] = rd_data[lane*SYM_W+:SYM_W];
    end
  end

  // Output register
  reg out_valid;
  reg out_soc;
  reg out_cut;
  reg [DATA_W-1:0] out_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_soc   <= 1'b0;
      out_cut   <= 1'b0;
      out_data  <= {DATA_W{1'b0}};
    end else begin
      out_valid <= tag_valid;
      out_soc   <= tag_first;
      out_cut   <= tag_cut;
      out_data  <= tag_valid ? merged : {DATA_W{1'b0}};
    end
  end

  assign enc_out_valid = out_valid;
  assign enc_out_soc   = out_soc;
  assign enc_out_data  = out_data;
  assign enc_out_cut   = out_cut;

endmodule
