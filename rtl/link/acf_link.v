// Flit link layer: transmit buffer and scheduler, receive check and order,
// and the APB4 registers. The top level only connects the units.
module acf_link #(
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
    tx_in_valid,
    tx_in_ready,
    tx_in_data,
    line_tx_valid,
    line_tx_ready,
    line_tx_sof,
    line_tx_data,
    line_rx_valid,
    line_rx_sof,
    line_rx_data,
    line_rx_poison,
    rx_out_valid,
    rx_out_sof,
    rx_out_data,
    link_up,
    retrain_req,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  `include "acf_link_defs.vh"

  input wire clk;
  input wire rst_n;

  // Protocol transmit
  input wire tx_in_valid;
  output wire tx_in_ready;
  input wire [LINE_W-1:0] tx_in_data;

  // Line transmit
  output wire line_tx_valid;
  input wire line_tx_ready;
  output wire line_tx_sof;
  output wire [LINE_W-1:0] line_tx_data;

  // Line receive
  input wire line_rx_valid;
  input wire line_rx_sof;
  input wire [LINE_W-1:0] line_rx_data;
  input wire line_rx_poison;

  // Protocol receive
  output wire rx_out_valid;
  output wire rx_out_sof;
  output wire [OUT_W-1:0] rx_out_data;

  // Link state
  output wire link_up;
  output wire retrain_req;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // Transmit buffer
  wire [SEQ_W-1:0] txb_wr_seq;
  wire txb_take_last;
  wire [SEQ_W-1:0] txb_base_seq;
  wire txb_ack_moved;
  wire [LINE_W-1:0] txb_rd_data;
  wire txb_ev_ack_err;

  // Transmit scheduler
  wire sch_rd_valid;
  wire [SEQ_W-1:0] sch_rd_seq;
  wire [BEAT_W-1:0] sch_rd_beat;
  wire [SEQ_W-1:0] sch_send_seq;
  wire sch_hold_valid;
  wire [SEQ_W-1:0] sch_hold_seq;
  wire sch_req_taken;
  wire sch_retrain;
  wire sch_ev_payload;
  wire sch_ev_nop;
  wire sch_ev_replay;
  wire sch_ev_req_sel;
  wire sch_ev_req_gbn;
  wire sch_ev_req_drop;
  wire sch_ev_expiry;

  // Receive check
  wire rxc_gate_valid;
  wire [SEQ_W-1:0] rxc_gate_seq;
  wire rxc_wr_valid;
  wire [RX_ROW_W-1:0] rxc_wr_row;
  wire [OUT_W-1:0] rxc_wr_data;
  wire rxc_res_valid;
  wire [RES_W-1:0] rxc_res;
  wire rxc_ev_stray;

  // Receive order
  wire rxo_gate_ok;
  wire [SEQ_W-1:0] rxo_ack;
  wire rxo_req_valid;
  wire rxo_req_kind;
  wire [SEQ_W-1:0] rxo_req_seq;
  wire rxo_link_up;
  wire rxo_init_seen;
  wire rxo_peer_ack_valid;
  wire [SEQ_W-1:0] rxo_peer_ack;
  wire rxo_peer_req_valid;
  wire rxo_peer_req_kind;
  wire [SEQ_W-1:0] rxo_peer_req_seq;
  wire rxo_ev_delivered;
  wire rxo_ev_bad;
  wire rxo_ev_dup;
  wire rxo_ev_ignored;
  wire rxo_ev_past;
  wire rxo_ev_peer_restart;
  wire rxo_ev_no_init;

  // Registers
  wire cfg_sel_en;
  wire [TIMER_W-1:0] cfg_replay_timeout;
  wire [LIMIT_W-1:0] cfg_replay_limit;
  wire [TIMER_W-1:0] cfg_req_timeout;
  wire [TIMER_W-1:0] cfg_init_holdoff;
  wire reg_retrain_clear;
  wire reg_retrain_req;
  wire [EVENTS-1:0] link_events;

  // Sizes the protocol relies on. A wrong build stops at elaboration on a
  // module that does not exist.
  localparam SIZES_OK = (RX_FLITS <= TX_FLITS) &&
      (RX_FLITS + 2 * TX_FLITS + 1 <= SEQ_NUMS) &&
      ((1 << TX_W) == TX_FLITS) && ((1 << RX_W) == RX_FLITS) &&
      (FLIT_BEATS >= 2) && (FLIT_BEATS % 2 == 0) && ((1 << BEAT_W) == FLIT_BEATS) &&
      (HDR_USED <= HDR_W) && (CRC_W <= LINE_W) && (CRC_W <= 64);

  generate
    if (!SIZES_OK) begin : g_bad_sizes
      acf_link_sizes_not_supported u_stop ();
    end
  endgenerate

  assign link_up = rxo_link_up;
  assign retrain_req = reg_retrain_req;

  // Counter events
  assign link_events[EV_TX_PAYLOAD] = sch_ev_payload;
  assign link_events[EV_TX_NOP] = sch_ev_nop;
  assign link_events[EV_TX_REPLAY] = sch_ev_replay;
  assign link_events[EV_RX_DELIVERED] = rxo_ev_delivered;
  assign link_events[EV_RX_BAD] = rxo_ev_bad;
  assign link_events[EV_RX_DUP] = rxo_ev_dup;
  assign link_events[EV_REQ_SEL] = sch_ev_req_sel;
  assign link_events[EV_REQ_GBN] = sch_ev_req_gbn;
  assign link_events[EV_REQ_DROP] = sch_ev_req_drop;
  assign link_events[EV_EXPIRY] = sch_ev_expiry;
  assign link_events[EV_ACK_ERR] = txb_ev_ack_err;
  assign link_events[EV_STRAY] = rxc_ev_stray;
  assign link_events[EV_IGNORED] = rxo_ev_ignored;
  assign link_events[EV_PAST] = rxo_ev_past;
  assign link_events[EV_PEER_RESTART] = rxo_ev_peer_restart;
  assign link_events[EV_NO_INIT] = rxo_ev_no_init;

  acf_link_tx_buf #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_tx_buf (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(tx_in_valid),
      .tx_in_ready(tx_in_ready),
      .tx_in_data(tx_in_data),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .sch_send_seq(sch_send_seq),
      .sch_hold_valid(sch_hold_valid),
      .sch_hold_seq(sch_hold_seq),
      .sch_rd_valid(sch_rd_valid),
      .sch_rd_seq(sch_rd_seq),
      .sch_rd_beat(sch_rd_beat),
      .txb_rd_data(txb_rd_data),
      .txb_wr_seq(txb_wr_seq),
      .txb_take_last(txb_take_last),
      .txb_base_seq(txb_base_seq),
      .txb_ack_moved(txb_ack_moved),
      .txb_ev_ack_err(txb_ev_ack_err)
  );

  acf_link_tx_sched #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_tx_sched (
      .clk(clk),
      .rst_n(rst_n),
      .line_tx_valid(line_tx_valid),
      .line_tx_ready(line_tx_ready),
      .line_tx_sof(line_tx_sof),
      .line_tx_data(line_tx_data),
      .txb_wr_seq(txb_wr_seq),
      .txb_take_last(txb_take_last),
      .txb_base_seq(txb_base_seq),
      .txb_ack_moved(txb_ack_moved),
      .txb_rd_data(txb_rd_data),
      .sch_rd_valid(sch_rd_valid),
      .sch_rd_seq(sch_rd_seq),
      .sch_rd_beat(sch_rd_beat),
      .sch_send_seq(sch_send_seq),
      .sch_hold_valid(sch_hold_valid),
      .sch_hold_seq(sch_hold_seq),
      .rxo_ack(rxo_ack),
      .rxo_req_valid(rxo_req_valid),
      .rxo_req_kind(rxo_req_kind),
      .rxo_req_seq(rxo_req_seq),
      .sch_req_taken(sch_req_taken),
      .rxo_link_up(rxo_link_up),
      .rxo_init_seen(rxo_init_seen),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .rxo_peer_req_valid(rxo_peer_req_valid),
      .rxo_peer_req_kind(rxo_peer_req_kind),
      .rxo_peer_req_seq(rxo_peer_req_seq),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_replay_limit(cfg_replay_limit),
      .reg_retrain_clear(reg_retrain_clear),
      .sch_retrain(sch_retrain),
      .sch_ev_payload(sch_ev_payload),
      .sch_ev_nop(sch_ev_nop),
      .sch_ev_replay(sch_ev_replay),
      .sch_ev_req_sel(sch_ev_req_sel),
      .sch_ev_req_gbn(sch_ev_req_gbn),
      .sch_ev_req_drop(sch_ev_req_drop),
      .sch_ev_expiry(sch_ev_expiry)
  );

  acf_link_rx_check #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_rx_check (
      .clk(clk),
      .rst_n(rst_n),
      .line_rx_valid(line_rx_valid),
      .line_rx_sof(line_rx_sof),
      .line_rx_data(line_rx_data),
      .line_rx_poison(line_rx_poison),
      .rxc_gate_valid(rxc_gate_valid),
      .rxc_gate_seq(rxc_gate_seq),
      .rxo_gate_ok(rxo_gate_ok),
      .rxc_wr_valid(rxc_wr_valid),
      .rxc_wr_row(rxc_wr_row),
      .rxc_wr_data(rxc_wr_data),
      .rxc_res_valid(rxc_res_valid),
      .rxc_res(rxc_res),
      .rxc_ev_stray(rxc_ev_stray)
  );

  acf_link_rx_order #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_rx_order (
      .clk(clk),
      .rst_n(rst_n),
      .rxc_gate_valid(rxc_gate_valid),
      .rxc_gate_seq(rxc_gate_seq),
      .rxo_gate_ok(rxo_gate_ok),
      .rxc_wr_valid(rxc_wr_valid),
      .rxc_wr_row(rxc_wr_row),
      .rxc_wr_data(rxc_wr_data),
      .rxc_res_valid(rxc_res_valid),
      .rxc_res(rxc_res),
      .rx_out_valid(rx_out_valid),
      .rx_out_sof(rx_out_sof),
      .rx_out_data(rx_out_data),
      .rxo_ack(rxo_ack),
      .rxo_req_valid(rxo_req_valid),
      .rxo_req_kind(rxo_req_kind),
      .rxo_req_seq(rxo_req_seq),
      .sch_req_taken(sch_req_taken),
      .rxo_link_up(rxo_link_up),
      .rxo_init_seen(rxo_init_seen),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .rxo_peer_req_valid(rxo_peer_req_valid),
      .rxo_peer_req_kind(rxo_peer_req_kind),
      .rxo_peer_req_seq(rxo_peer_req_seq),
      .cfg_sel_en(cfg_sel_en),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_init_holdoff(cfg_init_holdoff),
      .rxo_ev_delivered(rxo_ev_delivered),
      .rxo_ev_bad(rxo_ev_bad),
      .rxo_ev_dup(rxo_ev_dup),
      .rxo_ev_ignored(rxo_ev_ignored),
      .rxo_ev_past(rxo_ev_past),
      .rxo_ev_peer_restart(rxo_ev_peer_restart),
      .rxo_ev_no_init(rxo_ev_no_init)
  );

  acf_link_regs #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg_sel_en(cfg_sel_en),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_replay_limit(cfg_replay_limit),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_init_holdoff(cfg_init_holdoff),
      .reg_retrain_clear(reg_retrain_clear),
      .reg_retrain_req(reg_retrain_req),
      .sch_retrain(sch_retrain),
      .rxo_link_up(rxo_link_up),
      .link_events(link_events)
  );

endmodule
