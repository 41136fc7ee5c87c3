// APB4 registers of the link layer: identification, controls, timers, status
// and the 48-bit event counters.
// Every access takes one wait state. Read data and the error are registered in
// the first access cycle and writes are applied in the second. Event pulses
// and CLEAR are registered together in front of the counters, so an event
// reaches a read two cycles after its pulse.
module acf_link_regs #(
    parameter integer LINE_W = 320,
    parameter integer FLIT_BEATS = 8,
    parameter integer SEQ_W = 10,
    parameter integer TX_FLITS = 128,
    parameter integer RX_FLITS = 64,
    parameter integer CRC_W = 64,
    parameter [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693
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
    cfg_sel_en,
    cfg_replay_timeout,
    cfg_replay_limit,
    cfg_req_timeout,
    cfg_init_holdoff,
    reg_retrain_clear,
    reg_retrain_req,
    sch_retrain,
    rxo_link_up,
    link_events
);

  `include "acf_link_defs.vh"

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

  // Controls
  output wire cfg_sel_en;
  output wire [TIMER_W-1:0] cfg_replay_timeout;
  output wire [LIMIT_W-1:0] cfg_replay_limit;
  output wire [TIMER_W-1:0] cfg_req_timeout;
  output wire [TIMER_W-1:0] cfg_init_holdoff;
  output wire reg_retrain_clear;
  output wire reg_retrain_req;

  // Status and events
  input wire sch_retrain;
  input wire rxo_link_up;
  input wire [EVENTS-1:0] link_events;

  // Register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_PARAMS = 12'h004;
  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_STATUS = 12'h00C;
  localparam [11:0] ADDR_REPLAY_TIMEOUT = 12'h010;
  localparam [11:0] ADDR_REPLAY_LIMIT = 12'h014;
  localparam [11:0] ADDR_REQ_TIMEOUT = 12'h018;
  localparam [11:0] ADDR_INIT_HOLDOFF = 12'h01C;
  localparam [8:0] COUNTER_FIRST = 9'h008;
  localparam integer COUNTER_SEL_W = 4;
  localparam integer CNT_HIGH_W = CNT_W - 32;

  // Counters, at 0x040 + 8 * index in the order of the register table
  localparam integer CNT_TX_PAYLOAD = 0;
  localparam integer CNT_TX_NOPS = 1;
  localparam integer CNT_TX_REPLAYS = 2;
  localparam integer CNT_RX_DELIVERED = 3;
  localparam integer CNT_RX_BAD = 4;
  localparam integer CNT_RX_DUPS = 5;
  localparam integer CNT_REQ_SEL = 6;
  localparam integer CNT_REQ_GBN = 7;
  localparam integer CNT_REQ_DROPS = 8;
  localparam integer CNT_EXPIRIES = 9;
  localparam integer CNT_ACK_ERRS = 10;
  localparam integer CNT_STRAY_BEATS = 11;
  localparam integer CNT_RX_IGNORED = 12;
  localparam integer CNT_RX_DISCARDS = 13;
  localparam integer CNT_PEER_RESTARTS = 14;
  localparam integer CNT_NO_INIT = 15;
  localparam integer COUNTERS = 16;

  // CTRL and STATUS bits
  localparam integer CTRL_SEL_EN = 0;
  localparam integer CTRL_CLEAR = 1;
  localparam integer STATUS_RETRAIN = 0;
  localparam integer STATUS_LINK_UP = 1;
  localparam integer STATUS_PEER_RESTART = 2;
  localparam integer STATUS_NO_INIT = 3;

  localparam [31:0] PARAMS_VALUE = {RX_W[7:0], TX_W[7:0], SEQ_W[7:0], FLIT_BEATS[7:0]};

  reg apb_setup_seen;
  reg apb_ready_q;
  reg apb_error_q;
  reg [31:0] apb_rdata_q;
  reg [CNT_HIGH_W-1:0] reg_capture_q;
  reg reg_sel_en_q;
  reg [TIMER_W-1:0] reg_replay_timeout_q;
  reg [LIMIT_W-1:0] reg_replay_limit_q;
  reg [TIMER_W-1:0] reg_req_timeout_q;
  reg [TIMER_W-1:0] reg_init_holdoff_q;
  reg reg_retrain_clear_q;
  reg reg_peer_restart_q;
  reg reg_no_init_q;

  // APB access phases
  wire apb_first = psel && penable && apb_setup_seen && !apb_ready_q;
  wire apb_done = psel && penable && apb_ready_q;
  wire apb_write = apb_done && pwrite;

  // Address decode
  wire [11:0] word_addr = {paddr[11:2], 2'b00};
  wire [8:0] counter_offset = paddr[11:3] - COUNTER_FIRST;
  wire [COUNTER_SEL_W-1:0] counter_sel = counter_offset[COUNTER_SEL_W-1:0];
  wire high_word = paddr[2];

  wire sel_id = (word_addr == ADDR_ID);
  wire sel_params = (word_addr == ADDR_PARAMS);
  wire sel_ctrl = (word_addr == ADDR_CTRL);
  wire sel_status = (word_addr == ADDR_STATUS);
  wire sel_replay_timeout = (word_addr == ADDR_REPLAY_TIMEOUT);
  wire sel_replay_limit = (word_addr == ADDR_REPLAY_LIMIT);
  wire sel_req_timeout = (word_addr == ADDR_REQ_TIMEOUT);
  wire sel_init_holdoff = (word_addr == ADDR_INIT_HOLDOFF);
  wire sel_counter = (paddr[11:3] >= COUNTER_FIRST) && (counter_offset < COUNTERS[8:0]);
  wire mapped = sel_id || sel_params || sel_ctrl || sel_status || sel_replay_timeout ||
      sel_replay_limit || sel_req_timeout || sel_init_holdoff || sel_counter;

  // Writes
  wire write_ctrl = apb_write && sel_ctrl && pstrb[0];
  wire write_status = apb_write && sel_status && pstrb[0];
  wire clear_write = write_ctrl && pwdata[CTRL_CLEAR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_sel_en_q <= 1'b1;
      reg_replay_timeout_q <= REPLAY_TIMEOUT_RESET;
      reg_replay_limit_q <= REPLAY_LIMIT_RESET;
      reg_req_timeout_q <= REQ_TIMEOUT_RESET;
      reg_init_holdoff_q <= INIT_HOLDOFF_RESET;
      reg_retrain_clear_q <= 1'b0;
    end else begin
      if (write_ctrl) reg_sel_en_q <= pwdata[CTRL_SEL_EN];

      if (apb_write && sel_replay_timeout) begin
        if (pstrb[0]) reg_replay_timeout_q[7:0] <= pwdata[7:0];
        if (pstrb[1]) reg_replay_timeout_q[15:8] <= pwdata[15:8];
      end

      if (apb_write && sel_replay_limit && pstrb[0]) reg_replay_limit_q <= pwdata[7:0];

      if (apb_write && sel_req_timeout) begin
        if (pstrb[0]) reg_req_timeout_q[7:0] <= pwdata[7:0];
        if (pstrb[1]) reg_req_timeout_q[15:8] <= pwdata[15:8];
      end

      if (apb_write && sel_init_holdoff) begin
        if (pstrb[0]) reg_init_holdoff_q[7:0] <= pwdata[7:0];
        if (pstrb[1]) reg_init_holdoff_q[15:8] <= pwdata[15:8];
      end

      reg_retrain_clear_q <= write_status && pwdata[STATUS_RETRAIN];
    end
  end

  // Counter inputs
  wire [COUNTERS-1:0] counter_event;

  assign counter_event[CNT_TX_PAYLOAD] = link_events[EV_TX_PAYLOAD];
  assign counter_event[CNT_TX_NOPS] = link_events[EV_TX_NOP];
  assign counter_event[CNT_TX_REPLAYS] = link_events[EV_TX_REPLAY];
  assign counter_event[CNT_RX_DELIVERED] = link_events[EV_RX_DELIVERED];
  assign counter_event[CNT_RX_BAD] = link_events[EV_RX_BAD];
  assign counter_event[CNT_RX_DUPS] = link_events[EV_RX_DUP];
  assign counter_event[CNT_REQ_SEL] = link_events[EV_REQ_SEL];
  assign counter_event[CNT_REQ_GBN] = link_events[EV_REQ_GBN];
  assign counter_event[CNT_REQ_DROPS] = link_events[EV_REQ_DROP];
  assign counter_event[CNT_EXPIRIES] = link_events[EV_EXPIRY];
  assign counter_event[CNT_ACK_ERRS] = link_events[EV_ACK_ERR];
  assign counter_event[CNT_STRAY_BEATS] = link_events[EV_STRAY];
  assign counter_event[CNT_RX_IGNORED] = link_events[EV_IGNORED];
  assign counter_event[CNT_RX_DISCARDS] = link_events[EV_PAST];
  assign counter_event[CNT_PEER_RESTARTS] = link_events[EV_PEER_RESTART];
  assign counter_event[CNT_NO_INIT] = link_events[EV_NO_INIT];

  // Retrain causes of a reset of one end alone, sticky until written with
  // one. A cause in the cycle of the write stays set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_peer_restart_q <= 1'b0;
      reg_no_init_q <= 1'b0;
    end else begin
      if (link_events[EV_PEER_RESTART]) reg_peer_restart_q <= 1'b1;
      else if (write_status && pwdata[STATUS_PEER_RESTART]) reg_peer_restart_q <= 1'b0;

      if (link_events[EV_NO_INIT]) reg_no_init_q <= 1'b1;
      else if (write_status && pwdata[STATUS_NO_INIT]) reg_no_init_q <= 1'b0;
    end
  end

  // Events and CLEAR registered together, so the 48-bit adders start at a
  // flop. An event registered in the cycle of the clear is dropped.
  reg [COUNTERS-1:0] reg_event_q;
  reg reg_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_event_q <= {COUNTERS{1'b0}};
      reg_clear_q <= 1'b0;
    end else begin
      reg_event_q <= counter_event;
      reg_clear_q <= clear_write;
    end
  end

  // Counters
  wire [COUNTERS*CNT_W-1:0] reg_counts;

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      reg [CNT_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q <= {CNT_W{1'b0}};
        else if (reg_clear_q) count_q <= {CNT_W{1'b0}};
        else if (reg_event_q[index]) count_q <= count_q + 1'b1;
      end

      assign reg_counts[index*CNT_W+:CNT_W] = count_q;
    end
  endgenerate

  // Read data. The sixteen counters fill the counter select.
  wire [CNT_W-1:0] counter_value = reg_counts[counter_sel*CNT_W+:CNT_W];
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (sel_id) read_value = LINK_ID;
    if (sel_params) read_value = PARAMS_VALUE;
    if (sel_ctrl) read_value[CTRL_SEL_EN] = reg_sel_en_q;
    if (sel_status) begin
      read_value[STATUS_RETRAIN] = sch_retrain;
      read_value[STATUS_LINK_UP] = rxo_link_up;
      read_value[STATUS_PEER_RESTART] = reg_peer_restart_q;
      read_value[STATUS_NO_INIT] = reg_no_init_q;
    end
    if (sel_replay_timeout) read_value[TIMER_W-1:0] = reg_replay_timeout_q;
    if (sel_replay_limit) read_value[LIMIT_W-1:0] = reg_replay_limit_q;
    if (sel_req_timeout) read_value[TIMER_W-1:0] = reg_req_timeout_q;
    if (sel_init_holdoff) read_value[TIMER_W-1:0] = reg_init_holdoff_q;
    if (sel_counter) begin
      read_value = high_word ? {{(64 - CNT_W) {1'b0}}, reg_capture_q} : counter_value[31:0];
    end
  end

  // One wait state, response registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_setup_seen <= 1'b0;
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= 32'd0;
      reg_capture_q <= {CNT_HIGH_W{1'b0}};
    end else begin
      if (psel && !penable) apb_setup_seen <= 1'b1;
      else if (apb_done) apb_setup_seen <= 1'b0;
      apb_ready_q <= apb_first;
      if (apb_first) begin
        apb_error_q <= !mapped;
        apb_rdata_q <= (pwrite || !mapped) ? 32'd0 : read_value;
        if (!pwrite && sel_counter && !high_word) reg_capture_q <= counter_value[CNT_W-1:32];
      end
    end
  end

  assign prdata = apb_rdata_q;
  assign pready = apb_ready_q;
  assign pslverr = apb_ready_q && apb_error_q;
  assign cfg_sel_en = reg_sel_en_q;
  assign cfg_replay_timeout = reg_replay_timeout_q;
  assign cfg_replay_limit = reg_replay_limit_q;
  assign cfg_req_timeout = reg_req_timeout_q;
  assign cfg_init_holdoff = reg_init_holdoff_q;
  assign reg_retrain_clear = reg_retrain_clear_q;
  assign reg_retrain_req = sch_retrain || reg_peer_restart_q || reg_no_init_q;

endmodule
