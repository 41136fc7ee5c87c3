// Proof harness for the receive path at the formal size
module acf_formal_rx #(
    parameter integer SYM_W = 4,
    parameter integer LANES = 4,
    parameter integer T_MAX = 2,
    parameter integer N_MAX = 15,
    parameter integer FIELD_POLY = 'h13,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1,
    parameter integer FREE_DATA = 1,
    parameter integer FREE_ERASE = 1,
    parameter integer DETECT_ONLY = 0,
    parameter integer FIXED_CODE = 0,
    parameter integer DENSE = 0,
    parameter integer TAG_LIMIT = 64,
    parameter integer INPUT_CYCLES = 256
) (
    clk,
    rx_in_valid,
    rx_in_soc,
    rx_in_data,
    rx_in_erase,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    tag_word_init
);

  `include "acf_defs.vh"

  localparam integer CYCLE_W = 8;
  localparam integer COUNT_W = 6;
  localparam integer F_SAT = NSYN + 1;
  localparam integer STATUS_LAG = 2;
  localparam integer DETECT_STATUS_LAG = 4;

  // A cut word is known to end only at the cutting SOC, which can come long
  // after its last beat left, so its status is timed from that SOC instead.
  localparam integer CUT_STATUS_LAG = 5;

  input logic clk;
  input logic rx_in_valid;
  input logic rx_in_soc;
  input logic [DATA_W-1:0] rx_in_data;
  input logic [LANES-1:0] rx_in_erase;
  input logic reg_rx_pend_valid;
  input logic [CODE_W-1:0] reg_rx_pend_code;
  input logic [COUNT_W-1:0] tag_word_init;

  // Zero data and erasures keep the decoder datapath out of the ordering proof
  logic [DATA_W-1:0] in_data;
  logic [LANES-1:0] in_erase;

  assign in_data = (FREE_DATA != 0) ? rx_in_data : '0;
  assign in_erase = (FREE_ERASE != 0) ? rx_in_erase : '0;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Receive path
  logic rx_out_valid;
  logic rx_out_soc;
  logic [DATA_W-1:0] rx_out_data;
  logic rx_out_poison;
  logic rx_sts_valid;
  logic rx_sts_uncorr;
  logic rx_sts_detect;
  logic rx_sts_cut;
  logic [L_W-1:0] rx_sts_symbols;
  logic [BITCNT_W-1:0] rx_sts_bits;
  logic [F_W-1:0] rx_sts_erasures;
  logic ing_code_take;

  acf_rx #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(in_data),
      .rx_in_erase(in_erase),
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(ing_code_take),
      .ing_code_active(),
      .ing_ts_now(),
      .ing_stray_s1(),
      .rx_out_valid(rx_out_valid),
      .rx_out_soc(rx_out_soc),
      .rx_out_data(rx_out_data),
      .rx_out_poison(rx_out_poison),
      .rx_sts_valid(rx_sts_valid),
      .rx_sts_uncorr(rx_sts_uncorr),
      .rx_sts_detect(rx_sts_detect),
      .rx_sts_cut(rx_sts_cut),
      .rx_sts_symbols(rx_sts_symbols),
      .rx_sts_bits(rx_sts_bits),
      .rx_sts_erasures(rx_sts_erasures)
  );

  // Legal codes only, as the register block checks them
  logic [N_W-1:0] pend_n;
  logic [T_W-1:0] pend_t;
  logic [T_W-1:0] pend_lim;

  assign pend_n = reg_rx_pend_code[CD_N+:N_W];
  assign pend_t = reg_rx_pend_code[CD_T+:T_W];
  assign pend_lim = reg_rx_pend_code[CD_LIM+:T_W];

  always @* begin
    if (reg_rx_pend_valid) begin
      assume (pend_t >= 1 && pend_t <= T_MAX);
      assume (pend_n <= N_MAX && pend_n > LANES * pend_t);
      assume (pend_lim <= pend_t);
    end
    if (FIXED_CODE != 0 && DETECT_ONLY == 0) assume (!reg_rx_pend_valid);
    if (FIXED_CODE != 0 && DETECT_ONLY != 0) assume (pend_n == N_MAX && pend_t == T_MAX && pend_lim == T_MAX);
    if (DETECT_ONLY != 0 && rx_in_valid && rx_in_soc) begin
      assume (reg_rx_pend_valid && reg_rx_pend_code[CD_DET]);
    end
  end

  // Port framing, modelled from the interface specification
  logic [CYCLE_W-1:0] now;
  logic [CODE_W-1:0] act_code;
  logic in_open;
  logic [BEAT_W-1:0] in_count;
  logic [N_W-1:0] in_n;
  logic [T_W-1:0] in_t;
  logic in_detect;
  logic [F_W-1:0] in_f;
  logic [COUNT_W-1:0] in_socs;

  logic in_soc;
  logic in_cont;
  logic in_accept;
  logic in_cut;
  logic [CODE_W-1:0] soc_code;
  logic [N_W-1:0] cur_n;
  logic [T_W-1:0] cur_t;
  logic cur_detect;
  logic [BEAT_W-1:0] cur_beats;
  logic [BEAT_W-1:0] beat_index;
  logic beat_last;
  logic [LANES-1:0] beat_keep;
  logic [F_W+LANES-1:0] beat_f;
  logic [F_W-1:0] word_f;

  assign soc_code = reg_rx_pend_valid ? reg_rx_pend_code : act_code;
  assign in_soc = rx_in_valid && rx_in_soc;
  assign in_cont = rx_in_valid && !rx_in_soc && in_open;
  assign in_accept = in_soc || in_cont;
  assign in_cut = in_soc && in_open;
  assign cur_n = in_soc ? soc_code[CD_N+:N_W] : in_n;
  assign cur_t = in_soc ? soc_code[CD_T+:T_W] : in_t;
  assign cur_detect = in_soc ? (DETECT_EN != 0) && soc_code[CD_DET] : in_detect;
  assign cur_beats = BEAT_W'((cur_n + LANES - 1) / LANES);
  assign beat_index = in_soc ? '0 : in_count;
  assign beat_last = in_accept && beat_index + 1 == cur_beats;

  always @* begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_keep[lane] = !beat_last || LANES * beat_index + lane < cur_n;
    end
    beat_f = (in_soc ? '0 : in_f) + ((ERASURE_EN != 0) ? $countones(in_erase & beat_keep) : 0);
    word_f = (beat_f > F_SAT) ? F_W'(F_SAT) : F_W'(beat_f);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      act_code <= '0;
      act_code[CD_N+:N_W] <= N_MAX;
      act_code[CD_T+:T_W] <= T_MAX;
      act_code[CD_LIM+:T_W] <= T_MAX;
      in_open <= 1'b0;
      in_count <= '0;
      in_n <= '0;
      in_t <= '0;
      in_detect <= 1'b0;
      in_f <= '0;
      in_socs <= '0;
    end else begin
      now <= now + 1'b1;
      if (in_soc && reg_rx_pend_valid) act_code <= reg_rx_pend_code;
      if (in_soc) in_socs <= in_socs + 1'b1;
      if (in_accept) begin
        in_open <= !beat_last;
        in_count <= beat_index + 1'b1;
        in_n <= cur_n;
        in_t <= cur_t;
        in_detect <= cur_detect;
        in_f <= word_f;
      end
    end
  end

  // Traffic limits: the followed word, the cycles with input, no gap inside
  // a word and no stray beat
  always @* begin
    assume (tag_word_init < TAG_LIMIT);
    assume (now < INPUT_CYCLES || !rx_in_valid);
    if (DENSE != 0 && rst_n) begin
      assume (!in_open || rx_in_valid);
      assume (in_open || !rx_in_valid || rx_in_soc);
    end
  end

  // The followed word, picked freely and numbered by its SOC
  logic [COUNT_W-1:0] tag_word;
  logic tag_started;
  logic tag_done;
  logic tag_cut;
  logic tag_detect;
  logic tag_iter;
  logic [T_W-1:0] tag_t;
  logic [F_W-1:0] tag_f;
  logic [BEAT_W-1:0] tag_k;
  logic [BEAT_W-1:0] tag_recv;
  logic [CYCLE_W-1:0] tag_start;
  logic [CYCLE_W-1:0] tag_end;
  logic [CYCLE_W-1:0] tag_arrival[0:B_MAX-1];
  logic [DATA_W-1:0] tag_data[0:B_MAX-1];
  logic tag_open;
  logic tag_soc;

  assign tag_soc = in_soc && in_socs == tag_word;
  assign tag_open = tag_started && !tag_done;

  always @(posedge clk) begin
    if (!rst_n) tag_word <= tag_word_init;
  end

  always @(posedge clk) begin
    if (tag_soc || in_cont && tag_open) begin
      tag_arrival[beat_index] <= now;
      tag_data[beat_index] <= in_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_started <= 1'b0;
      tag_done <= 1'b0;
      tag_cut <= 1'b0;
      tag_detect <= 1'b0;
      tag_iter <= 1'b0;
      tag_t <= '0;
      tag_f <= '0;
      tag_k <= '0;
      tag_recv <= '0;
      tag_start <= '0;
      tag_end <= '0;
    end else if (in_cut && tag_open) begin
      tag_done <= 1'b1;
      tag_cut <= 1'b1;
      tag_k <= in_count;
      tag_start <= now - in_count;
      tag_end <= now - 1'b1;
    end else if (tag_soc || in_cont && tag_open) begin
      tag_started <= 1'b1;
      tag_recv <= beat_index + 1'b1;
      tag_f <= word_f;
      if (tag_soc) begin
        tag_detect <= cur_detect;
        tag_t <= cur_t;
      end
      if (beat_last) begin
        tag_done <= 1'b1;
        tag_iter <= !cur_detect && word_f <= 2 * cur_t;
        tag_k <= cur_beats;
        tag_start <= now + 1'b1 - cur_beats;
        tag_end <= now;
      end
    end
  end

  // Output side
  logic [COUNT_W-1:0] out_words;
  logic [BEAT_W-1:0] out_count;
  logic [COUNT_W-1:0] sts_words;
  logic [CYCLE_W-1:0] out_last_cycle;
  logic out_any;
  logic [COUNT_W-1:0] out_word;
  logic [BEAT_W-1:0] out_index;
  logic out_tag;
  logic sts_tag;
  logic [CYCLE_W-1:0] tag_bypass_due;
  logic tag_pass;
  logic tag_out_seen;
  logic [CYCLE_W-1:0] tag_out_last;

  assign out_word = rx_out_soc ? out_words : out_words - 1'b1;
  assign out_index = rx_out_soc ? '0 : out_count;
  assign out_tag = rx_out_valid && out_word == tag_word;
  assign sts_tag = rx_sts_valid && sts_words == tag_word;
  assign tag_pass = tag_detect || tag_done && (tag_cut || !tag_iter);

  always @* begin
    tag_bypass_due = tag_arrival[out_index] + D_BYPASS;
    if (out_any && out_last_cycle + 1'b1 > tag_bypass_due) tag_bypass_due = out_last_cycle + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_words <= '0;
      out_count <= '0;
      sts_words <= '0;
      out_last_cycle <= '0;
      out_any <= 1'b0;
      tag_out_seen <= 1'b0;
      tag_out_last <= '0;
    end else begin
      if (out_tag) begin
        tag_out_seen <= 1'b1;
        tag_out_last <= now;
      end
      if (rx_out_valid) begin
        out_words <= out_words + rx_out_soc;
        out_count <= out_index + 1'b1;
        out_last_cycle <= now;
        out_any <= 1'b1;
      end
      if (rx_sts_valid) sts_words <= sts_words + 1'b1;
    end
  end

  // Every output beat and status is matched to its input word below, for
  // whichever word the solver picks, so no global count is compared here.
  always @* begin
    if (rst_n) begin
      assert (!rx_out_valid || rx_out_soc || out_words != '0);
      assert (!sts_tag || tag_out_seen);
    end
  end

  // The followed word leaves once, whole, in its place and on time
  always @* begin
    if (rst_n) begin
      assert (!out_tag || tag_started && out_index < tag_recv);
      assert (!(out_tag && !tag_detect) || tag_done);
      assert (!(rx_out_valid && rx_out_soc && out_word == tag_word + 1'b1) || out_count == tag_k);
      assert (!sts_tag || tag_done);
      assert (!sts_tag || out_words - 1'b1 != tag_word || out_count == tag_k);
      assert (!(out_tag && !tag_detect) || now == tag_start + LATENCY + out_index);
      assert (!(out_tag && tag_detect) || now == tag_bypass_due);
      assert (!(out_tag && tag_pass) || rx_out_data == tag_data[out_index]);
      assert (!(out_tag && tag_pass) || rx_out_poison == !tag_detect);
      assert (!(sts_tag && !tag_detect) || now == tag_start + LATENCY + tag_k - 1 + STATUS_LAG);
      assert (!(sts_tag && tag_detect) || tag_out_seen && (now <= tag_out_last + DETECT_STATUS_LAG ||
          tag_cut && now <= tag_end + 1 + CUT_STATUS_LAG));
      assert (!sts_tag || rx_sts_cut == tag_cut && rx_sts_detect == tag_detect);
      assert (!sts_tag || rx_sts_erasures == tag_f);
      assert (!(sts_tag && tag_pass && !tag_detect) || rx_sts_uncorr && rx_sts_symbols == '0 && rx_sts_bits == '0);
      assert (!(tag_done && !tag_detect) || now <= tag_start + LATENCY + tag_k - 1 + STATUS_LAG || sts_words > tag_word);
      assert (!(tag_done && tag_detect) || now <= tag_end + LATENCY + DETECT_STATUS_LAG || sts_words > tag_word);
    end
  end

endmodule
