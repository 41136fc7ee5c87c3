// Receive ingress. We register the port, frame words from the code taken at
// their SOC, write every accepted beat to the delay buffer at s1 and hand
// beats and word-end records to the syndrome unit at s2. Erased lanes are
// turned into locators alpha^d from a running per-word base and compacted
// onto the word's erasure list as the beats stream in.
module acf_ingress #(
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
    rx_in_valid,
    rx_in_soc,
    rx_in_data,
    rx_in_erase,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    ing_code_take,
    ing_code_active,
    ing_ts_now,
    ing_row_wr_s1,
    ing_row_addr_s1,
    ing_row_data_s1,
    ing_row_first_s1,
    ing_row_detect_s1,
    ing_row_ts_s1,
    ing_stray_s1,
    ing_beat_valid_s2,
    ing_beat_first_s2,
    ing_beat_data_s2,
    ing_wend_valid_s2,
    ing_wend_desc_s2,
    ing_wend_eras_s2
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Receive port
  input wire rx_in_valid;
  input wire rx_in_soc;
  input wire [DATA_W-1:0] rx_in_data;
  // Left unread in a build without erasure decoding
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LANES-1:0] rx_in_erase;
  /* verilator lint_on UNUSEDSIGNAL */

  // Code registers
  input wire reg_rx_pend_valid;
  input wire [CODE_W-1:0] reg_rx_pend_code;
  output wire ing_code_take;
  output wire [CODE_W-1:0] ing_code_active;

  // Timebase
  output wire [TS_W-1:0] ing_ts_now;

  // Delay-buffer write and row tags
  output wire ing_row_wr_s1;
  output wire [ROW_W-1:0] ing_row_addr_s1;
  output wire [DATA_W-1:0] ing_row_data_s1;
  output wire ing_row_first_s1;
  output wire ing_row_detect_s1;
  output wire [TS_W-1:0] ing_row_ts_s1;
  output wire ing_stray_s1;

  // Beats and word-end records to the syndrome unit
  output wire ing_beat_valid_s2;
  output wire ing_beat_first_s2;
  output wire [DATA_W-1:0] ing_beat_data_s2;
  output wire ing_wend_valid_s2;
  output wire [WD_W-1:0] ing_wend_desc_s2;
  output wire [NSYN*SYM_W-1:0] ing_wend_eras_s2;

  localparam integer SPAN_W = N_W + 1;
  localparam integer LIST_W = NSYN * SYM_W;
  localparam integer ROM_DEPTH = 1 << N_W;
  localparam integer CMP_W = (F_W > T_W + 1) ? F_W : T_W + 1;

  localparam [N_W-1:0] N_DEFAULT = N_MAX[N_W-1:0];
  localparam [T_W-1:0] T_DEFAULT = T_MAX[T_W-1:0];
  localparam [CODE_W-1:0] CODE_DEFAULT = code_of(N_DEFAULT, T_DEFAULT, T_DEFAULT);
  localparam [BEAT_W-1:0] BEATS_DEFAULT = B_MAX[BEAT_W-1:0];
  localparam integer PAD_DEFAULT_INT = LANES * B_MAX - N_MAX;
  localparam [LANE_W-1:0] PAD_DEFAULT = PAD_DEFAULT_INT[LANE_W-1:0];
  localparam [LANES-1:0] KEEP_DEFAULT = {LANES{1'b1}} >> PAD_DEFAULT_INT;
  localparam [SPAN_W-1:0] LANES_SPAN = LANES[SPAN_W-1:0];
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam integer F_SAT_INT = NSYN + 1;
  localparam [F_W-1:0] F_SAT = F_SAT_INT[F_W-1:0];
  localparam [SYM_W-1:0] XBASE_DEFAULT = gf_alpha_pow(N_MAX - 1);
  localparam [SYM_W-1:0] BEAT_STEP = gf_alpha_pow(-LANES);

  integer lane;
  integer shape_beat;

  function [CODE_W-1:0] code_of;
    input [N_W-1:0] n;
    input [T_W-1:0] t;
    input [T_W-1:0] limit;
    begin
      code_of = {CODE_W{1'b0}};
      code_of[CD_N+:N_W] = n;
      code_of[CD_T+:T_W] = t;
      code_of[CD_LIM+:T_W] = limit;
    end
  endfunction

  // Shape of the pending code
  wire [N_W-1:0] pend_n = reg_rx_pend_code[CD_N+:N_W];
  reg [BEAT_W-1:0] pend_beats;
  reg [LANE_W-1:0] pend_pad;
  reg [LANES-1:0] pend_keep;
  reg [SPAN_W-1:0] shape_span;
  reg [LANE_W-1:0] shape_room;
  reg [BEAT_W-1:0] shape_count;

  always @* begin
    pend_beats = BEAT_ONE;
    pend_pad = {LANE_W{1'b0}};
    shape_span = {SPAN_W{1'b0}};
    shape_room = {LANE_W{1'b0}};
    shape_count = {BEAT_W{1'b0}};
    for (shape_beat = 1; shape_beat <= B_MAX; shape_beat = shape_beat + 1) begin
      shape_count = shape_count + BEAT_ONE;
      shape_room  = shape_span[LANE_W-1:0] + LANES_SPAN[LANE_W-1:0] - pend_n[LANE_W-1:0];
      if ({1'b0, pend_n} > shape_span) begin
        pend_beats = shape_count;
        pend_pad   = shape_room;
      end
      shape_span = shape_span + LANES_SPAN;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pend_keep[lane] = ({1'b0, lane[LANE_W-1:0]} + {1'b0, pend_pad}) < LANES_SPAN[LANE_W:0];
    end
  end

  // Timebase
  reg [TS_W-1:0] ing_ts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_ts_q <= {TS_W{1'b0}};
    else ing_ts_q <= ing_ts_q + 1'b1;
  end

  assign ing_ts_now = ing_ts_q;

  // Code switch. We take the pending code in the port cycle of the SOC, so a
  // code that software writes in that same cycle stays pending for the next
  // word, as the register block expects.
  wire ing_take = rx_in_valid & rx_in_soc & reg_rx_pend_valid;

  reg [CODE_W-1:0] act_code_q;
  reg [BEAT_W-1:0] act_beats_q;
  reg [LANE_W-1:0] act_pad_q;
  reg [LANES-1:0] act_keep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_code_q  <= CODE_DEFAULT;
      act_beats_q <= BEATS_DEFAULT;
      act_pad_q   <= PAD_DEFAULT;
      act_keep_q  <= KEEP_DEFAULT;
    end else if (ing_take) begin
      act_code_q  <= reg_rx_pend_code;
      act_beats_q <= pend_beats;
      act_pad_q   <= pend_pad;
      act_keep_q  <= pend_keep;
    end
  end

  assign ing_code_take   = ing_take;
  assign ing_code_active = act_code_q;

  // Input register
  reg in_valid_s1;
  reg in_soc_s1;
  reg [TS_W-1:0] in_ts_s1;
  reg [DATA_W-1:0] in_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_soc_s1 <= 1'b0;
      in_ts_s1 <= {TS_W{1'b0}};
    end else begin
      in_valid_s1 <= rx_in_valid;
      in_soc_s1 <= rx_in_soc;
      in_ts_s1 <= ing_ts_q;
    end
  end

  always @(posedge clk) begin
    in_data_s1 <= rx_in_data;
  end

  // Framing state
  reg ing_seen_q;
  reg ing_open_q;
  reg ing_final_q;
  reg [BEAT_W-1:0] ing_count_q;
  reg [ROW_W-1:0] ing_row_q;
  reg [SEQ_W-1:0] ing_seq_q;
  reg [SLOT_W-1:0] ing_slot_q;

  // Code and shape of the open word
  reg [CODE_W-1:0] word_code_q;
  reg [BEAT_W-1:0] word_beats_q;
  reg [LANE_W-1:0] word_pad_q;
  reg [LANES-1:0] word_keep_q;
  reg [ROW_W-1:0] word_row_q;
  reg [F_W-1:0] word_f_q;
  reg [LIST_W-1:0] word_list_q;

  // Beat classification
  wire ing_soc_s1 = in_valid_s1 & in_soc_s1;
  wire ing_cont_s1 = in_valid_s1 & ~in_soc_s1 & ing_open_q;
  wire ing_acc_s1 = ing_soc_s1 | ing_cont_s1;
  wire ing_cut_s1 = ing_soc_s1 & ing_open_q;
  wire ing_stray = in_valid_s1 & ~in_soc_s1 & ~ing_open_q & ing_seen_q;

  wire [BEAT_W-1:0] ing_index_s1 = ing_soc_s1 ? {BEAT_W{1'b0}} : ing_count_q;
  wire [BEAT_W-1:0] ing_next_s1 = ing_index_s1 + BEAT_ONE;
  wire ing_last_s1 = ing_soc_s1 ? (act_beats_q == BEAT_ONE) : (ing_cont_s1 & ing_final_q);

  wire [CODE_W-1:0] cur_code = ing_soc_s1 ? act_code_q : word_code_q;
  wire [BEAT_W-1:0] cur_beats = ing_soc_s1 ? act_beats_q : word_beats_q;
  wire [LANE_W-1:0] cur_pad = ing_soc_s1 ? act_pad_q : word_pad_q;
  wire [LANES-1:0] cur_keep = ing_soc_s1 ? act_keep_q : word_keep_q;
  wire [ROW_W-1:0] cur_row = ing_soc_s1 ? ing_row_q : word_row_q;
  wire [LANES-1:0] beat_keep = ing_last_s1 ? cur_keep : {LANES{1'b1}};

  // Erasure list
  wire [F_W-1:0] eras_f_next;
  wire [LIST_W-1:0] eras_list_next;

  generate
    if (ERASURE_EN != 0) begin : g_erasure
      reg [LANES-1:0] in_erase_s1;
      wire [LANES-1:0] eras_mask = in_erase_s1 & beat_keep;
      wire [LANES*SYM_W-1:0] eras_locator;
      wire [F_W-1:0] eras_base = ing_soc_s1 ? {F_W{1'b0}} : word_f_q;
      wire [NSYN-1:0] eras_slot_valid;
      wire [LIST_W-1:0] eras_slot_data;
      wire [LCNT_W-1:0] eras_count;
      wire [LIST_W-1:0] eras_kept = ing_soc_s1 ? {LIST_W{1'b0}} : word_list_q;
      wire [F_W+LCNT_W-1:0] eras_sum = {{LCNT_W{1'b0}}, eras_base} + {{F_W{1'b0}}, eras_count};
      wire [SYM_W-1:0] xbase_rom[0:ROM_DEPTH-1];
      reg [SYM_W-1:0] xbase_act_q;
      reg [SYM_W-1:0] xbase_word_q;
      wire [SYM_W-1:0] xbase_pend = xbase_rom[pend_n];
      wire [SYM_W-1:0] cur_xbase = ing_soc_s1 ? xbase_act_q : xbase_word_q;
      genvar rom_n;
      genvar eras_lane;
      genvar eras_slot;

      // alpha^(n-1) by n
      for (rom_n = 0; rom_n < ROM_DEPTH; rom_n = rom_n + 1) begin : g_xbase_rom
        localparam [SYM_W-1:0] ENTRY = gf_alpha_pow(rom_n - 1);
        assign xbase_rom[rom_n] = ENTRY;
      end

      always @(posedge clk) begin
        in_erase_s1 <= rx_in_erase;
      end

      for (eras_lane = 0; eras_lane < LANES; eras_lane = eras_lane + 1) begin : g_locator
        localparam [SYM_W-1:0] LANE_STEP = gf_alpha_pow(-eras_lane);
        assign eras_locator[eras_lane*SYM_W+:SYM_W] = gf_mul(cur_xbase, LANE_STEP);
      end

      acf_compact #(
          .IN_N(LANES),
          .OUT_N(NSYN),
          .W(SYM_W),
          .BASE_W(F_W),
          .CNT_W(LCNT_W)
      ) u_compact (
          .in_mask  (eras_mask),
          .in_data  (eras_locator),
          .in_base  (eras_base),
          .out_valid(eras_slot_valid),
          .out_data (eras_slot_data),
          .out_count(eras_count)
      );

      for (eras_slot = 0; eras_slot < NSYN; eras_slot = eras_slot + 1) begin : g_append
        assign eras_list_next[eras_slot*SYM_W+:SYM_W] = eras_slot_valid[eras_slot] ?
            eras_slot_data[eras_slot*SYM_W+:SYM_W] : eras_kept[eras_slot*SYM_W+:SYM_W];
      end

      assign eras_f_next = (eras_sum > {{LCNT_W{1'b0}}, F_SAT}) ? F_SAT : eras_sum[F_W-1:0];

      // Running base alpha^(n-1-LANES*beat) of the open word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xbase_act_q  <= XBASE_DEFAULT;
          xbase_word_q <= XBASE_DEFAULT;
        end else begin
          if (ing_take) xbase_act_q <= xbase_pend;
          if (ing_acc_s1) xbase_word_q <= gf_mul(cur_xbase, BEAT_STEP);
        end
      end
    end else begin : g_no_erasure
      assign eras_f_next = {F_W{1'b0}};
      assign eras_list_next = {LIST_W{1'b0}};
    end
  endgenerate

  // Framing update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seen_q  <= 1'b0;
      ing_open_q  <= 1'b0;
      ing_final_q <= 1'b0;
      ing_count_q <= {BEAT_W{1'b0}};
      ing_row_q   <= {ROW_W{1'b0}};
    end else begin
      if (ing_soc_s1) ing_seen_q <= 1'b1;
      // Flag the next beat as the last one ahead of time to keep the count
      // compare off the erasure path.
      if (ing_acc_s1) begin
        ing_open_q  <= ~ing_last_s1;
        ing_final_q <= (ing_next_s1 + BEAT_ONE) == cur_beats;
        ing_count_q <= ing_next_s1;
        ing_row_q   <= ing_row_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_code_q <= CODE_DEFAULT;
      word_beats_q <= BEATS_DEFAULT;
      word_pad_q <= PAD_DEFAULT;
      word_keep_q <= KEEP_DEFAULT;
      word_row_q <= {ROW_W{1'b0}};
      word_f_q <= {F_W{1'b0}};
    end else begin
      if (ing_soc_s1) begin
        word_code_q  <= act_code_q;
        word_beats_q <= act_beats_q;
        word_pad_q   <= act_pad_q;
        word_keep_q  <= act_keep_q;
        word_row_q   <= ing_row_q;
      end
      if (ing_acc_s1) begin
        word_f_q <= eras_f_next;
      end
    end
  end

  // Only read while a word is open, and cleared by its SOC
  always @(posedge clk) begin
    if (ing_acc_s1) word_list_q <= eras_list_next;
  end

  // Delay-buffer write
  wire cur_detect = (DETECT_EN != 0) & cur_code[CD_DET];

  assign ing_row_wr_s1 = ing_acc_s1;
  assign ing_row_addr_s1 = ing_row_q;
  assign ing_row_data_s1 = in_data_s1;
  assign ing_row_first_s1 = ing_soc_s1;
  assign ing_row_detect_s1 = cur_detect;
  assign ing_row_ts_s1 = in_ts_s1;
  assign ing_stray_s1 = ing_stray;

  // Word-end record
  wire rec_valid = ing_cut_s1 | (ing_acc_s1 & ing_last_s1);
  wire [CODE_W-1:0] rec_code = ing_cut_s1 ? word_code_q : cur_code;
  wire [BEAT_W-1:0] rec_k = ing_cut_s1 ? ing_count_q : ing_next_s1;
  wire [BEAT_W-1:0] rec_back = ing_cut_s1 ? ing_count_q : ing_index_s1;
  wire [TS_W-1:0] rec_vts = in_ts_s1 - {{(TS_W - BEAT_W) {1'b0}}, rec_back};
  wire [F_W-1:0] rec_f = ing_cut_s1 ? word_f_q : eras_f_next;
  wire rec_detect = (DETECT_EN != 0) & rec_code[CD_DET];
  reg [CMP_W-1:0] rec_f_wide;
  reg [CMP_W-1:0] rec_twice_t;

  always @* begin
    rec_f_wide = {CMP_W{1'b0}};
    rec_f_wide[F_W-1:0] = rec_f;
    rec_twice_t = {CMP_W{1'b0}};
    rec_twice_t[T_W:0] = {rec_code[CD_T+:T_W], 1'b0};
  end

  wire rec_iter = ~rec_detect & ~ing_cut_s1 & (rec_f_wide <= rec_twice_t);

  reg [WD_W-1:0] rec_desc;

  always @* begin
    rec_desc = {WD_W{1'b0}};
    rec_desc[WD_SEQ+:SEQ_W] = ing_seq_q;
    rec_desc[WD_VTS+:TS_W] = rec_vts;
    rec_desc[WD_K+:BEAT_W] = rec_k;
    rec_desc[WD_ROW+:ROW_W] = ing_cut_s1 ? word_row_q : cur_row;
    rec_desc[WD_N+:N_W] = rec_code[CD_N+:N_W];
    rec_desc[WD_T+:T_W] = rec_code[CD_T+:T_W];
    rec_desc[WD_LIM+:T_W] = rec_code[CD_LIM+:T_W];
    rec_desc[WD_DET] = rec_detect;
    rec_desc[WD_B+:BEAT_W] = ing_cut_s1 ? word_beats_q : cur_beats;
    rec_desc[WD_PAD+:LANE_W] = ing_cut_s1 ? word_pad_q : cur_pad;
    rec_desc[WD_CUT] = ing_cut_s1;
    rec_desc[WD_F+:F_W] = rec_f;
    rec_desc[WD_ITER] = rec_iter;
    rec_desc[WD_SLOT+:SLOT_W] = ing_slot_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seq_q  <= {SEQ_W{1'b0}};
      ing_slot_q <= {SLOT_W{1'b0}};
    end else if (rec_valid) begin
      ing_seq_q <= ing_seq_q + 1'b1;
      if (rec_iter) ing_slot_q <= ing_slot_q + 1'b1;
    end
  end

  // Stage s2
  reg beat_valid_s2;
  reg beat_first_s2;
  reg [DATA_W-1:0] beat_data_s2;
  reg wend_valid_s2;
  reg [WD_W-1:0] wend_desc_s2;
  reg [LIST_W-1:0] wend_eras_s2;
  reg [DATA_W-1:0] beat_zeroed;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      beat_zeroed[lane*SYM_W+:SYM_W] = in_data_s1[lane*SYM_W+:SYM_W] & {SYM_W{beat_keep[lane]}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_first_s2 <= 1'b0;
      wend_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s2 <= ing_acc_s1;
      beat_first_s2 <= ing_soc_s1;
      wend_valid_s2 <= rec_valid;
    end
  end

  always @(posedge clk) begin
    if (ing_acc_s1) beat_data_s2 <= beat_zeroed;
    if (rec_valid) begin
      wend_desc_s2 <= rec_desc;
      wend_eras_s2 <= ing_cut_s1 ? word_list_q : eras_list_next;
    end
  end

  assign ing_beat_valid_s2 = beat_valid_s2;
  assign ing_beat_first_s2 = beat_first_s2;
  assign ing_beat_data_s2  = beat_data_s2;
  assign ing_wend_valid_s2 = wend_valid_s2;
  assign ing_wend_desc_s2  = wend_desc_s2;
  assign ing_wend_eras_s2  = wend_eras_s2;

endmodule
