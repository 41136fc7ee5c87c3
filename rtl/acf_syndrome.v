// Syndrome unit. Every beat is folded into NSYN accumulators by Horner's rule,
// one constant XOR matrix per syndrome over all lanes and the feedback term.
// A first beat restarts the accumulators, so words run back to back. In the
// cycle after a word end we test the held sums for zero, which goes straight
// out with the descriptor, and scale them by alpha^(-(FCR+j)*pad) to take the
// pad lanes out of the degrees. The full record leaves a cycle later.
module acf_syndrome #(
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
    in_beat_valid,
    in_beat_first,
    in_beat_data,
    in_wend_valid,
    in_wend_desc,
    in_wend_eras,
    syn_end_valid,
    syn_end_desc,
    syn_end_zero,
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_eras,
    syn_rec_syn
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Beats and word-end records
  input wire in_beat_valid;
  input wire in_beat_first;
  input wire [DATA_W-1:0] in_beat_data;
  input wire in_wend_valid;
  input wire [WD_W-1:0] in_wend_desc;
  // Left unread in a build without erasure decoding
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NSYN*SYM_W-1:0] in_wend_eras;
  /* verilator lint_on UNUSEDSIGNAL */

  // Word end with zero flag, a cycle ahead of the record
  output wire syn_end_valid;
  output wire [WD_W-1:0] syn_end_desc;
  output wire syn_end_zero;

  // Word record with syndromes
  output wire syn_rec_valid;
  output wire [WD_W-1:0] syn_rec_desc;
  output wire [NSYN*SYM_W-1:0] syn_rec_eras;
  output wire [NSYN*SYM_W-1:0] syn_rec_syn;

  localparam integer SYN_W = NSYN * SYM_W;
  localparam integer PAD_VALUES = 1 << LANE_W;

  reg [SYN_W-1:0] syn_acc_s1;
  reg [SYN_W-1:0] syn_hold_s1;
  reg syn_valid_s1;
  reg [WD_W-1:0] syn_desc_s1;

  reg syn_valid_s2;
  reg [WD_W-1:0] syn_desc_s2;
  reg [SYN_W-1:0] syn_syn_s2;

  wire [SYN_W-1:0] syn_acc_next;
  wire [SYN_W-1:0] syn_scaled_s1;
  wire [SYN_W-1:0] syn_hold_next;
  wire [T_W-1:0] syn_t_s1;
  wire [LANE_W-1:0] syn_pad_s1;

  assign syn_t_s1   = syn_desc_s1[WD_T+:T_W];
  assign syn_pad_s1 = syn_desc_s1[WD_PAD+:LANE_W];

  genvar j;
  genvar lane;
  genvar pad;
  generate
    for (j = 0; j < NSYN; j = j + 1) begin : g_syn
      localparam [SYM_W-1:0] BEAT_ROOT = gf_alpha_pow((FCR + j) * LANES);

      wire [SYM_W*LANES-1:0] lane_terms;
      wire [SYM_W*PAD_VALUES-1:0] pad_table;
      wire [SYM_W-1:0] feedback;
      wire [SYM_W-1:0] pad_factor;
      reg [SYM_W-1:0] beat_sum;
      integer i;

      // Lane weights
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam [SYM_W-1:0] LANE_ROOT = gf_alpha_pow((FCR + j) * (LANES - 1 - lane));
        assign lane_terms[lane*SYM_W+:SYM_W] = gf_mul(in_beat_data[lane*SYM_W+:SYM_W], LANE_ROOT);
      end

      // Horner step
      assign feedback = in_beat_first ? {SYM_W{1'b0}} : gf_mul(
          syn_acc_s1[j*SYM_W+:SYM_W], BEAT_ROOT
      );

      always @* begin
        beat_sum = feedback;
        for (i = 0; i < LANES; i = i + 1) beat_sum = beat_sum ^ lane_terms[i*SYM_W+:SYM_W];
      end

      assign syn_acc_next[j*SYM_W+:SYM_W] = beat_sum;

      // Pad correction
      for (pad = 0; pad < PAD_VALUES; pad = pad + 1) begin : g_pad
        localparam [SYM_W-1:0] PAD_ROOT = gf_alpha_pow(-(FCR + j) * pad);
        assign pad_table[pad*SYM_W+:SYM_W] = PAD_ROOT;
      end

      assign pad_factor = pad_table[syn_pad_s1*SYM_W+:SYM_W];
      assign syn_scaled_s1[j*SYM_W+:SYM_W] = gf_mul(syn_hold_s1[j*SYM_W+:SYM_W], pad_factor);
    end
  endgenerate

  // A cut word's record comes with the next word's first beat, which must not
  // be folded into the cut word.
  assign syn_hold_next = in_wend_desc[WD_CUT] ? syn_acc_s1 : syn_acc_next;

  // Accumulate
  always @(posedge clk) begin
    if (in_beat_valid) syn_acc_s1 <= syn_acc_next;
  end

  // Word end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_valid_s1 <= 1'b0;
    else syn_valid_s1 <= in_wend_valid;
  end

  always @(posedge clk) begin
    if (in_wend_valid) begin
      syn_hold_s1 <= syn_hold_next;
      syn_desc_s1 <= in_wend_desc;
    end
  end

  // Zero check over the word's 2t syndromes
  reg [NSYN-1:0] syn_nonzero_s1;
  integer k;

  always @* begin
    for (k = 0; k < NSYN; k = k + 1) begin
      syn_nonzero_s1[k] = (|syn_hold_s1[k*SYM_W+:SYM_W]) && (k < 2 * syn_t_s1);
    end
  end

  // Record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_valid_s2 <= 1'b0;
    else syn_valid_s2 <= syn_valid_s1;
  end

  always @(posedge clk) begin
    if (syn_valid_s1) begin
      syn_desc_s2 <= syn_desc_s1;
      syn_syn_s2  <= syn_scaled_s1;
    end
  end

  // Erasure list
  generate
    if (ERASURE_EN != 0) begin : g_eras
      reg [SYN_W-1:0] syn_eras_s1;
      reg [SYN_W-1:0] syn_eras_s2;

      always @(posedge clk) begin
        if (in_wend_valid) syn_eras_s1 <= in_wend_eras;
        if (syn_valid_s1) syn_eras_s2 <= syn_eras_s1;
      end

      assign syn_rec_eras = syn_eras_s2;
    end else begin : g_no_eras
      assign syn_rec_eras = {SYN_W{1'b0}};
    end
  endgenerate

  assign syn_end_valid = syn_valid_s1;
  assign syn_end_desc  = syn_desc_s1;
  assign syn_end_zero  = ~|syn_nonzero_s1;

  assign syn_rec_valid = syn_valid_s2;
  assign syn_rec_desc  = syn_desc_s2;
  assign syn_rec_syn   = syn_syn_s2;

endmodule
