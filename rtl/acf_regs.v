// APB4 registers, receive and transmit code shadows and the statistics counters.
// Every access takes one wait state, with read data and error registered in the
// first access cycle and writes applied in the second.
module acf_regs #(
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
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    reg_rx_pend_valid,
    reg_rx_pend_code,
    ing_code_take,
    ing_code_active,
    reg_tx_pend_valid,
    reg_tx_pend_code,
    enc_code_take,
    enc_code_active,
    cor_sts_valid,
    cor_sts_uncorr,
    cor_sts_detect,
    cor_sts_cut,
    cor_sts_symbols,
    cor_sts_bits,
    ing_stray_s1
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  // The byte offset and pprot take no part in decoding
  // verilator lint_off UNUSEDSIGNAL
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  // verilator lint_on UNUSEDSIGNAL
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // Receive code
  output wire reg_rx_pend_valid;
  output wire [CODE_W-1:0] reg_rx_pend_code;
  input wire ing_code_take;
  input wire [CODE_W-1:0] ing_code_active;

  // Transmit code
  output wire reg_tx_pend_valid;
  output wire [CODE_W-1:0] reg_tx_pend_code;
  input wire enc_code_take;
  input wire [CODE_W-1:0] enc_code_active;

  // Statistics
  input wire cor_sts_valid;
  input wire cor_sts_uncorr;
  // Detect-only words are counted like any other word
  // verilator lint_off UNUSEDSIGNAL
  input wire cor_sts_detect;
  // verilator lint_on UNUSEDSIGNAL
  input wire cor_sts_cut;
  input wire [L_W-1:0] cor_sts_symbols;
  input wire [BITCNT_W-1:0] cor_sts_bits;
  input wire ing_stray_s1;

  // Register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_FEATURES = 12'h004;
  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_STATUS = 12'h00C;
  localparam [11:0] ADDR_RX_CODE = 12'h010;
  localparam [11:0] ADDR_RX_ACTIVE = 12'h014;
  localparam [11:0] ADDR_TX_CODE = 12'h018;
  localparam [11:0] ADDR_TX_ACTIVE = 12'h01C;
  localparam [5:0] PAGE_STATS = 6'h01;
  localparam [4:0] PAGE_HIST = 5'h01;

  // Block code and release 1.0
  localparam [15:0] ID_BLOCK = 16'hACF0;
  localparam [7:0] ID_MAJOR = 8'd1;
  localparam [7:0] ID_MINOR = 8'd0;
  localparam [31:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  // Statistics counters, at 0x040 + 8 * index
  localparam integer STAT_WORDS = 0;
  localparam integer STAT_CORR_WORDS = 1;
  localparam integer STAT_UNCORR_WORDS = 2;
  localparam integer STAT_CORR_SYMS = 3;
  localparam integer STAT_CORR_BITS = 4;
  localparam integer STAT_FRAME_ERRS = 5;
  localparam integer STATS = 6;
  localparam integer HIST_BINS = 16;
  localparam integer HIST_BIN_W = 4;
  localparam integer CNT_HIGH_W = CNT_W - 32;

  // Code register fields
  localparam integer RC_N = 0;
  localparam integer RC_N_W = 10;
  localparam integer RC_T = 16;
  localparam integer RC_LIM = 24;
  localparam integer RC_T_W = 4;
  localparam integer RC_DET = 31;
  localparam [CODE_W-1:0] DEFAULT_CODE = image_code(
      N_MAX[RC_N_W-1:0], T_MAX[RC_T_W-1:0], T_MAX[RC_T_W-1:0], 1'b0
  );

  // STATUS bits
  localparam integer ST_CFG_ERR = 0;
  localparam integer ST_RX_PENDING = 1;
  localparam integer ST_TX_PENDING = 2;

  // Code to register image
  function [31:0] code_image;
    input [CODE_W-1:0] code;
    input with_limit;
    begin
      code_image = 32'd0;
      code_image[RC_N+:RC_N_W] = {{(RC_N_W - N_W) {1'b0}}, code[CD_N+:N_W]};
      code_image[RC_T+:RC_T_W] = {{(RC_T_W - T_W) {1'b0}}, code[CD_T+:T_W]};
      if (with_limit) begin
        code_image[RC_LIM+:RC_T_W] = {{(RC_T_W - T_W) {1'b0}}, code[CD_LIM+:T_W]};
        code_image[RC_DET] = code[CD_DET];
      end
    end
  endfunction

  function [CODE_W-1:0] image_code;
    input [RC_N_W-1:0] n;
    input [RC_T_W-1:0] t;
    input [RC_T_W-1:0] limit;
    input detect;
    begin
      image_code = {CODE_W{1'b0}};
      image_code[CD_N+:N_W] = n[N_W-1:0];
      image_code[CD_T+:T_W] = t[T_W-1:0];
      image_code[CD_LIM+:T_W] = limit[T_W-1:0];
      image_code[CD_DET] = detect;
    end
  endfunction

  // n and t fields, the same check for both directions
  function code_length_legal;
    input [RC_N_W-1:0] n;
    input [RC_T_W-1:0] t;
    reg [31:0] n_wide;
    reg [31:0] t_wide;
    begin
      n_wide = {{(32 - RC_N_W) {1'b0}}, n};
      t_wide = {{(32 - RC_T_W) {1'b0}}, t};
      code_length_legal = (t_wide != 0) && (t_wide <= T_MAX) && (n_wide <= N_MAX) &&
          (n_wide > LANES * t_wide);
    end
  endfunction

  function [31:0] strobe_merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer byte_index;
    begin
      strobe_merge = old_value;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) strobe_merge[byte_index*8+:8] = new_value[byte_index*8+:8];
      end
    end
  endfunction

  reg apb_setup_seen;
  reg apb_ready_q;
  reg apb_error_q;
  reg [31:0] apb_rdata_q;
  reg [CNT_HIGH_W-1:0] capture_q;
  reg cfg_err_q;
  reg rx_pend_valid_q;
  reg [CODE_W-1:0] rx_pend_code_q;
  reg [CODE_W-1:0] rx_code_q;
  reg tx_pend_valid_q;
  reg [CODE_W-1:0] tx_pend_code_q;
  reg [CODE_W-1:0] tx_code_q;

  // APB access phases
  wire apb_first = psel && penable && apb_setup_seen && !apb_ready_q;
  wire apb_done = psel && penable && apb_ready_q;
  wire apb_write = apb_done && pwrite;

  // Address decode
  wire sel_stats = (paddr[11:6] == PAGE_STATS);
  wire sel_hist = (paddr[11:7] == PAGE_HIST);
  wire [2:0] stat_index = paddr[5:3];
  wire [HIST_BIN_W-1:0] hist_index = paddr[6:3];
  wire high_half = paddr[2];
  wire [11:0] word_addr = {paddr[11:2], 2'b00};

  wire sel_id = (word_addr == ADDR_ID);
  wire sel_features = (word_addr == ADDR_FEATURES);
  wire sel_ctrl = (word_addr == ADDR_CTRL);
  wire sel_status = (word_addr == ADDR_STATUS);
  wire sel_rx_code = (word_addr == ADDR_RX_CODE);
  wire sel_rx_active = (word_addr == ADDR_RX_ACTIVE);
  wire sel_tx_code = (word_addr == ADDR_TX_CODE);
  wire sel_tx_active = (word_addr == ADDR_TX_ACTIVE);
  wire sel_stat_counter = sel_stats && ({29'd0, stat_index} < STATS);
  wire mapped = sel_id || sel_features || sel_ctrl || sel_status || sel_rx_code ||
      sel_rx_active || sel_tx_code || sel_tx_active || sel_stat_counter || sel_hist;

  // Code writes
  wire [31:0] rx_image = code_image(rx_code_q, 1'b1);
  wire [31:0] tx_image = code_image(tx_code_q, 1'b0);
  // Bits outside the fields are dropped after the strobe merge
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] rx_merged = strobe_merge(rx_image, pwdata, pstrb);
  wire [31:0] tx_merged = strobe_merge(tx_image, pwdata, pstrb);
  // verilator lint_on UNUSEDSIGNAL
  wire [RC_N_W-1:0] rx_n = rx_merged[RC_N+:RC_N_W];
  wire [RC_T_W-1:0] rx_t = rx_merged[RC_T+:RC_T_W];
  wire [RC_T_W-1:0] rx_limit = rx_merged[RC_LIM+:RC_T_W];
  wire rx_detect = rx_merged[RC_DET];
  wire [RC_N_W-1:0] tx_n = tx_merged[RC_N+:RC_N_W];
  wire [RC_T_W-1:0] tx_t = tx_merged[RC_T+:RC_T_W];
  wire rx_legal = code_length_legal(
      rx_n, rx_t
  ) && (rx_limit <= rx_t) && (!rx_detect || (DETECT_EN != 0));
  wire tx_legal = code_length_legal(tx_n, tx_t);
  wire rx_write = apb_write && sel_rx_code;
  wire tx_write = apb_write && sel_tx_code;
  wire clear_write = apb_write && sel_ctrl && pstrb[0] && pwdata[0];
  wire cfg_err_clear = apb_write && sel_status && pstrb[0] && pwdata[ST_CFG_ERR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_err_q <= 1'b0;
      rx_code_q <= DEFAULT_CODE;
      rx_pend_valid_q <= 1'b0;
      rx_pend_code_q <= DEFAULT_CODE;
      tx_code_q <= DEFAULT_CODE;
      tx_pend_valid_q <= 1'b0;
      tx_pend_code_q <= DEFAULT_CODE;
    end else begin
      if (cfg_err_clear) cfg_err_q <= 1'b0;
      if ((rx_write && !rx_legal) || (tx_write && !tx_legal)) cfg_err_q <= 1'b1;

      if (ing_code_take) rx_pend_valid_q <= 1'b0;
      if (rx_write && rx_legal) begin
        rx_code_q <= image_code(rx_n, rx_t, rx_limit, rx_detect);
        rx_pend_code_q <= image_code(rx_n, rx_t, rx_limit, rx_detect);
        rx_pend_valid_q <= 1'b1;
      end

      if (enc_code_take) tx_pend_valid_q <= 1'b0;
      if (tx_write && tx_legal) begin
        tx_code_q <= image_code(tx_n, tx_t, {RC_T_W{1'b0}}, 1'b0);
        tx_pend_code_q <= image_code(tx_n, tx_t, {RC_T_W{1'b0}}, 1'b0);
        tx_pend_valid_q <= (ENCODER_EN != 0);
      end
    end
  end

  // Statistics
  // Events and CLEAR are registered together before the counters, so the
  // 48-bit adders start at a flop and an event in the CLEAR cycle is still lost.
  reg counter_clear;
  reg event_valid;
  reg event_uncorr;
  reg event_cut;
  reg event_stray;
  reg [L_W-1:0] event_symbols;
  reg [BITCNT_W-1:0] event_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear <= 1'b0;
      event_valid   <= 1'b0;
      event_stray   <= 1'b0;
    end else begin
      counter_clear <= clear_write;
      event_valid   <= cor_sts_valid;
      event_stray   <= ing_stray_s1;
    end
  end

  always @(posedge clk) begin
    event_uncorr <= cor_sts_uncorr;
    event_cut <= cor_sts_cut;
    event_symbols <= cor_sts_symbols;
    event_bits <= cor_sts_bits;
  end

  wire [CNT_W-1:0] stat_count[0:7];
  wire [CNT_W-1:0] hist_count[0:HIST_BINS-1];
  wire [1:0] frame_events = {1'b0, event_valid && event_cut} + {1'b0, event_stray};

  acf_reg_counter #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_cnt_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .inc_en(event_valid),
      .inc_value(1'b1),
      .count(stat_count[STAT_WORDS])
  );

  acf_reg_counter #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_cnt_corr_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .inc_en(event_valid && !event_uncorr && (event_symbols != 0)),
      .inc_value(1'b1),
      .count(stat_count[STAT_CORR_WORDS])
  );

  acf_reg_counter #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_cnt_uncorr_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .inc_en(event_valid && event_uncorr),
      .inc_value(1'b1),
      .count(stat_count[STAT_UNCORR_WORDS])
  );

  acf_reg_counter #(
      .WIDTH(CNT_W),
      .INC_W(L_W)
  ) u_cnt_corr_syms (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .inc_en(event_valid),
      .inc_value(event_symbols),
      .count(stat_count[STAT_CORR_SYMS])
  );

  acf_reg_counter #(
      .WIDTH(CNT_W),
      .INC_W(BITCNT_W)
  ) u_cnt_corr_bits (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .inc_en(event_valid),
      .inc_value(event_bits),
      .count(stat_count[STAT_CORR_BITS])
  );

  acf_reg_counter #(
      .WIDTH(CNT_W),
      .INC_W(2)
  ) u_cnt_frame_errs (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .inc_en(frame_events != 0),
      .inc_value(frame_events),
      .count(stat_count[STAT_FRAME_ERRS])
  );

  assign stat_count[6] = {CNT_W{1'b0}};
  assign stat_count[7] = {CNT_W{1'b0}};

  genvar bin;
  generate
    if (HISTOGRAM_EN != 0) begin : g_hist
      wire [31:0] word_symbols = {{(32 - L_W) {1'b0}}, event_symbols};
      wire [HIST_BIN_W-1:0] word_bin = (word_symbols >= HIST_BINS - 1) ?
          HIST_BINS[HIST_BIN_W-1:0] - 1'b1 : word_symbols[HIST_BIN_W-1:0];
      wire hist_event = event_valid && !event_uncorr;

      for (bin = 0; bin < HIST_BINS; bin = bin + 1) begin : g_bin
        acf_reg_counter #(
            .WIDTH(CNT_W),
            .INC_W(1)
        ) u_cnt_bin (
            .clk(clk),
            .rst_n(rst_n),
            .clear(counter_clear),
            .inc_en(hist_event && (word_bin == bin)),
            .inc_value(1'b1),
            .count(hist_count[bin])
        );
      end
    end else begin : g_no_hist
      for (bin = 0; bin < HIST_BINS; bin = bin + 1) begin : g_bin
        assign hist_count[bin] = {CNT_W{1'b0}};
      end
    end
  endgenerate

  // Read data
  wire [CNT_W-1:0] counter_value = sel_hist ? hist_count[hist_index] : stat_count[stat_index];
  wire [31:0] features = {
    SYM_W[7:0],
    T_MAX[7:0],
    LANES[7:0],
    3'd0,
    FCR != 0,
    HISTOGRAM_EN != 0,
    DETECT_EN != 0,
    ENCODER_EN != 0,
    ERASURE_EN != 0
  };

  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (sel_id) read_value = ID_VALUE;
    if (sel_features) read_value = features;
    if (sel_status) begin
      read_value[ST_CFG_ERR] = cfg_err_q;
      read_value[ST_RX_PENDING] = rx_pend_valid_q;
      read_value[ST_TX_PENDING] = tx_pend_valid_q;
    end
    if (sel_rx_code) read_value = rx_image;
    if (sel_rx_active) read_value = code_image(ing_code_active, 1'b1);
    if (sel_tx_code) read_value = tx_image;
    if (sel_tx_active) read_value = code_image(enc_code_active, 1'b0);
    if (sel_stat_counter || sel_hist) begin
      read_value = high_half ? {{(64 - CNT_W) {1'b0}}, capture_q} : counter_value[31:0];
    end
  end

  // One wait state, response registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_setup_seen <= 1'b0;
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= 32'd0;
      capture_q <= {CNT_HIGH_W{1'b0}};
    end else begin
      if (psel && !penable) apb_setup_seen <= 1'b1;
      else if (apb_done) apb_setup_seen <= 1'b0;
      apb_ready_q <= apb_first;
      if (apb_first) begin
        apb_error_q <= !mapped;
        apb_rdata_q <= (pwrite || !mapped) ? 32'd0 : read_value;
        if (!pwrite && (sel_stat_counter || sel_hist) && !high_half) begin
          capture_q <= counter_value[CNT_W-1:32];
        end
      end
    end
  end

  assign prdata = apb_rdata_q;
  assign pready = apb_ready_q;
  assign pslverr = apb_ready_q && apb_error_q;
  assign reg_rx_pend_valid = rx_pend_valid_q;
  assign reg_rx_pend_code = rx_pend_code_q;
  assign reg_tx_pend_valid = tx_pend_valid_q;
  assign reg_tx_pend_code = tx_pend_code_q;

endmodule
