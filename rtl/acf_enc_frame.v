// Encoder framing. The transmit code is taken at the port in the SOC cycle,
// then beats are registered and framed against it like the receive ingress.
// Every accepted beat goes to the output buffer, a masked copy with the
// parity and pad lanes zeroed goes to the syndrome instance, and each word
// end books the cycle in which the output stage starts reading the word.
module acf_enc_frame #(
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
    tx_in_valid,
    tx_in_soc,
    tx_in_data,
    reg_tx_pend_valid,
    reg_tx_pend_code,
    enc_code_take,
    enc_code_active,
    frm_row_wr_s1,
    frm_row_addr_s1,
    frm_row_data_s1,
    frm_sched_valid_s1,
    frm_sched_start_s1,
    frm_sched_beats_s1,
    frm_sched_row_s1,
    frm_sched_cut_s1,
    frm_beat_valid_s2,
    frm_beat_first_s2,
    frm_beat_data_s2,
    frm_wend_valid_s2,
    frm_wend_desc_s2
);

  `include "acf_defs.vh"
  localparam integer ENC_ROW_W = acf_clog2(ENC_ROWS);

  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] ing_ts_now;

  // Transmit input
  input wire tx_in_valid;
  input wire tx_in_soc;
  input wire [DATA_W-1:0] tx_in_data;

  // Code registers
  input wire reg_tx_pend_valid;
  // Limit and detect-only do not apply to the transmit side
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CODE_W-1:0] reg_tx_pend_code;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire enc_code_take;
  output wire [CODE_W-1:0] enc_code_active;

  // Output buffer write
  output wire frm_row_wr_s1;
  output wire [ENC_ROW_W-1:0] frm_row_addr_s1;
  output wire [DATA_W-1:0] frm_row_data_s1;

  // Word schedule
  output wire frm_sched_valid_s1;
  output wire [TS_W-1:0] frm_sched_start_s1;
  output wire [BEAT_W-1:0] frm_sched_beats_s1;
  output wire [ENC_ROW_W-1:0] frm_sched_row_s1;
  output wire frm_sched_cut_s1;

  // Syndrome instance feed
  output wire frm_beat_valid_s2;
  output wire frm_beat_first_s2;
  output wire [DATA_W-1:0] frm_beat_data_s2;
  output wire frm_wend_valid_s2;
  output wire [WD_W-1:0] frm_wend_desc_s2;

  localparam [N_W-1:0] RESET_N = N_MAX[N_W-1:0];
  localparam [T_W-1:0] RESET_T = T_MAX[T_W-1:0];
  localparam [BEAT_W-1:0] ONE_BEAT = 1;
  localparam [ENC_ROW_W-1:0] ONE_ROW = 1;
  localparam integer LANE_TOP = LANES - 1;
  localparam [LANE_W-1:0] LANE_MASK = LANE_TOP[LANE_W-1:0];
  localparam [N_W:0] ROUND_UP = LANE_TOP[N_W:0];

  // The read of beat 0 starts two cycles ahead of its output, and the word
  // end is seen at s1, one cycle after E for a complete word and two for a
  // cut word.
  localparam integer COMPLETE_LEAD_CYCLES = ENC_LATENCY - 2;
  localparam integer CUT_LEAD_CYCLES = ENC_LATENCY - 3;
  localparam [TS_W-1:0] COMPLETE_LEAD = COMPLETE_LEAD_CYCLES[TS_W-1:0];
  localparam [TS_W-1:0] CUT_LEAD = CUT_LEAD_CYCLES[TS_W-1:0];

  // Code shape: beats, pad lanes and the end of the message. The shifts
  // assume LANES is a power of two.
  function [BEAT_W+LANE_W+BEAT_W+LANE_W-1:0] code_shape;
    input [N_W-1:0] n;
    input [T_W-1:0] t;
    reg [N_W:0] rounded;
    reg [N_W-1:0] message;
    // Only the beat count bits of the shifted values are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [N_W:0] rounded_beats;
    reg [N_W-1:0] message_beats;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [BEAT_W-1:0] beats;
    reg [LANE_W-1:0] pad;
    begin
      rounded = {1'b0, n} + ROUND_UP;
      rounded_beats = rounded >> LANE_W;
      beats = rounded_beats[BEAT_W-1:0];
      pad = (~n[LANE_W-1:0] + 1'b1) & LANE_MASK;
      message = n - {{(N_W - T_W - 1) {1'b0}}, t, 1'b0};
      message_beats = message >> LANE_W;
      code_shape = {beats, pad, message_beats[BEAT_W-1:0], message[LANE_W-1:0]};
    end
  endfunction

  // Transmit code
  reg [N_W-1:0] enc_code_n;
  reg [T_W-1:0] enc_code_t;
  reg [BEAT_W-1:0] enc_code_beats;
  reg [LANE_W-1:0] enc_code_pad;
  reg [BEAT_W-1:0] enc_code_msg_beat;
  reg [LANE_W-1:0] enc_code_msg_lane;

  wire [N_W-1:0] pend_n;
  wire [T_W-1:0] pend_t;

  assign pend_n = reg_tx_pend_code[CD_N+:N_W];
  assign pend_t = reg_tx_pend_code[CD_T+:T_W];
  // The take is decided at the port, ahead of the input register, so that a
  // code written in the SOC cycle itself waits for the next word.
  assign enc_code_take = tx_in_valid && tx_in_soc && reg_tx_pend_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_code_n <= RESET_N;
      enc_code_t <= RESET_T;
      {enc_code_beats, enc_code_pad, enc_code_msg_beat, enc_code_msg_lane} <= code_shape(
          RESET_N, RESET_T
      );
    end else if (enc_code_take) begin
      enc_code_n <= pend_n;
      enc_code_t <= pend_t;
      {enc_code_beats, enc_code_pad, enc_code_msg_beat, enc_code_msg_lane} <= code_shape(
          pend_n, pend_t
      );
    end
  end

  assign enc_code_active = {{(CODE_W - CD_LIM) {1'b0}}, enc_code_t, enc_code_n};

  // Input register
  reg frm_valid_s1;
  reg frm_soc_s1;
  reg [DATA_W-1:0] frm_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_valid_s1 <= 1'b0;
      frm_soc_s1   <= 1'b0;
    end else begin
      frm_valid_s1 <= tx_in_valid;
      frm_soc_s1   <= tx_in_soc;
    end
  end

  always @(posedge clk) begin
    if (tx_in_valid) frm_data_s1 <= tx_in_data;
  end

  // Word state
  reg frm_open;
  reg [BEAT_W-1:0] frm_count;
  reg [ENC_ROW_W-1:0] frm_row_ptr;
  reg [ENC_ROW_W-1:0] frm_word_row;
  reg [T_W-1:0] frm_word_t;
  reg [BEAT_W-1:0] frm_word_beats;
  reg [LANE_W-1:0] frm_word_pad;
  reg [BEAT_W-1:0] frm_word_msg_beat;
  reg [LANE_W-1:0] frm_word_msg_lane;

  wire frm_start;
  wire frm_accept;
  wire frm_complete;
  wire frm_cut;
  wire [BEAT_W-1:0] frm_beat_index;
  wire [T_W-1:0] cur_t;
  wire [BEAT_W-1:0] cur_beats;
  wire [LANE_W-1:0] cur_pad;
  wire [BEAT_W-1:0] cur_msg_beat;
  wire [LANE_W-1:0] cur_msg_lane;
  wire [ENC_ROW_W-1:0] cur_row;

  assign frm_start = frm_valid_s1 && frm_soc_s1;
  assign frm_accept = frm_valid_s1 && (frm_soc_s1 || frm_open);
  assign frm_cut = frm_start && frm_open;
  assign frm_beat_index = frm_start ? {BEAT_W{1'b0}} : frm_count;

  assign cur_t = frm_start ? enc_code_t : frm_word_t;
  assign cur_beats = frm_start ? enc_code_beats : frm_word_beats;
  assign cur_pad = frm_start ? enc_code_pad : frm_word_pad;
  assign cur_msg_beat = frm_start ? enc_code_msg_beat : frm_word_msg_beat;
  assign cur_msg_lane = frm_start ? enc_code_msg_lane : frm_word_msg_lane;
  assign cur_row = frm_start ? frm_row_ptr : frm_word_row;

  assign frm_complete = frm_accept && (frm_beat_index == cur_beats - ONE_BEAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_open <= 1'b0;
      frm_count <= {BEAT_W{1'b0}};
      frm_row_ptr <= {ENC_ROW_W{1'b0}};
    end else if (frm_accept) begin
      frm_open <= !frm_complete;
      frm_count <= frm_beat_index + ONE_BEAT;
      frm_row_ptr <= frm_row_ptr + ONE_ROW;
    end
  end

  always @(posedge clk) begin
    if (frm_start) begin
      frm_word_row <= frm_row_ptr;
      frm_word_t <= enc_code_t;
      frm_word_beats <= enc_code_beats;
      frm_word_pad <= enc_code_pad;
      frm_word_msg_beat <= enc_code_msg_beat;
      frm_word_msg_lane <= enc_code_msg_lane;
    end
  end

  // Buffer write
  assign frm_row_wr_s1 = frm_accept;
  assign frm_row_addr_s1 = frm_row_ptr;
  assign frm_row_data_s1 = frm_data_s1;

  // Word schedule. A cut word ends in the cycle before its cutting SOC.
  assign frm_sched_valid_s1 = frm_complete || frm_cut;
  assign frm_sched_start_s1 = frm_cut ? ing_ts_now + CUT_LEAD - {{(TS_W - BEAT_W) {1'b0}}, frm_count} :
                                        ing_ts_now + COMPLETE_LEAD - {{(TS_W - BEAT_W) {1'b0}}, cur_beats};
  assign frm_sched_beats_s1 = frm_cut ? frm_count : cur_beats;
  assign frm_sched_row_s1 = frm_cut ? frm_word_row : cur_row;
  assign frm_sched_cut_s1 = frm_cut;

  // Message lanes of this beat
  reg [LANES-1:0] frm_keep_s1;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      frm_keep_s1[lane] = (frm_beat_index < cur_msg_beat) ||
          ((frm_beat_index == cur_msg_beat) && (lane < cur_msg_lane));
    end
  end

  // Word-end record, only the fields the parity path reads
  reg [WD_W-1:0] frm_wend_desc_s1;

  always @* begin
    frm_wend_desc_s1 = {WD_W{1'b0}};
    frm_wend_desc_s1[WD_T+:T_W] = cur_t;
    frm_wend_desc_s1[WD_PAD+:LANE_W] = cur_pad;
    frm_wend_desc_s1[WD_CUT] = frm_cut;
  end

  // Syndrome feed
  reg frm_beat_valid_q;
  reg frm_beat_first_q;
  reg [DATA_W-1:0] frm_beat_data_q;
  reg frm_wend_valid_q;
  reg [WD_W-1:0] frm_wend_desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_beat_valid_q <= 1'b0;
      frm_beat_first_q <= 1'b0;
      frm_wend_valid_q <= 1'b0;
    end else begin
      frm_beat_valid_q <= frm_accept;
      frm_beat_first_q <= frm_start;
      frm_wend_valid_q <= frm_complete || frm_cut;
    end
  end

  always @(posedge clk) begin
    if (frm_accept) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        frm_beat_data_q[lane*SYM_W+:SYM_W] <=
            frm_keep_s1[lane] ? frm_data_s1[lane*SYM_W+:SYM_W] : {SYM_W{1'b0}};
      end
    end
    if (frm_complete || frm_cut) frm_wend_desc_q <= frm_wend_desc_s1;
  end

  assign frm_beat_valid_s2 = frm_beat_valid_q;
  assign frm_beat_first_s2 = frm_beat_first_q;
  assign frm_beat_data_s2  = frm_beat_data_q;
  assign frm_wend_valid_s2 = frm_wend_valid_q;
  assign frm_wend_desc_s2  = frm_wend_desc_q;

endmodule
