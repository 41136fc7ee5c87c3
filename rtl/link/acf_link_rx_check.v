// Receive check. Line beats land in a beat register, where we frame them by
// SOF and beat count, request the write gate at beat 0 and pair beats into
// receive buffer rows for gated flits. The CRC state runs one full beat per
// cycle, and a flit's last beat goes through a narrower matrix whose result is
// compared a cycle later, so the verdict leaves three cycles after the port
// cycle of the last beat (or of the SOF that cut the flit).
module acf_link_rx_check #(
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
    line_rx_valid,
    line_rx_sof,
    line_rx_data,
    line_rx_poison,
    rxc_gate_valid,
    rxc_gate_seq,
    rxo_gate_ok,
    rxc_wr_valid,
    rxc_wr_row,
    rxc_wr_data,
    rxc_res_valid,
    rxc_res,
    rxc_ev_stray
);

  `include "acf_link_defs.vh"
  input wire clk;
  input wire rst_n;

  // Line receive port
  input wire line_rx_valid;
  input wire line_rx_sof;
  input wire [LINE_W-1:0] line_rx_data;
  input wire line_rx_poison;

  // Write gate, answered in the same cycle
  output wire rxc_gate_valid;
  output wire [SEQ_W-1:0] rxc_gate_seq;
  input wire rxo_gate_ok;

  // Receive buffer rows
  output wire rxc_wr_valid;
  output wire [RX_ROW_W-1:0] rxc_wr_row;
  output wire [OUT_W-1:0] rxc_wr_data;

  // Flit result and stray beat event
  output wire rxc_res_valid;
  output wire [RES_W-1:0] rxc_res;
  output wire rxc_ev_stray;

  localparam integer HDR_FIELDS_W = RES_W - RES_TYPE;
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};
  localparam [CRC_W-1:0] CRC_ONES = {CRC_W{1'b1}};

  // Beat register
  reg rxc_valid_s1;
  reg rxc_sof_s1;
  reg rxc_poison_s1;
  reg [LINE_W-1:0] rxc_data_s1;

  // Framing and flit state
  reg rxc_in_flit_q;
  reg rxc_seen_sof_q;
  reg [BEAT_W-1:0] rxc_beat_q;
  reg rxc_written_q;
  reg rxc_poisoned_q;
  reg [RX_W-1:0] rxc_slot_q;
  reg [HDR_FIELDS_W-1:0] rxc_hdr_q;
  reg [CRC_W-1:0] rxc_crc_q;
  reg [LINE_W-1:0] rxc_even_q;

  // Row write and stray event
  reg rxc_wr_valid_q;
  reg [RX_ROW_W-1:0] rxc_wr_row_q;
  reg [OUT_W-1:0] rxc_wr_data_q;
  reg rxc_ev_stray_q;

  // Flit end, then result
  reg rxc_end_s2;
  reg rxc_complete_s2;
  reg rxc_written_s2;
  reg [HDR_FIELDS_W-1:0] rxc_hdr_s2;
  reg [CRC_W-1:0] rxc_crc_s2;
  reg [CRC_W-1:0] rxc_crc_field_s2;
  reg rxc_res_valid_q;
  reg [RES_W-1:0] rxc_res_q;

  wire rxc_start_s1;
  wire rxc_cont_s1;
  wire rxc_stray_s1;
  wire rxc_cut_s1;
  wire rxc_last_s1;
  wire [BEAT_W-1:0] rxc_index_s1;
  wire rxc_gate_pass_s1;
  wire [HDR_FIELDS_W-1:0] rxc_hdr_fields_s1;
  wire [LINE_W-1:0] rxc_clean_s1;
  wire [CRC_W-1:0] rxc_crc_start_s1;
  wire [CRC_W-1:0] rxc_crc_beat_s1;
  wire [CRC_W-1:0] rxc_crc_last_s1;
  wire [RX_ROW_W-1:0] rxc_row_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_valid_s1 <= 1'b0;
      rxc_sof_s1 <= 1'b0;
      rxc_poison_s1 <= 1'b0;
    end else begin
      rxc_valid_s1 <= line_rx_valid;
      rxc_sof_s1 <= line_rx_sof;
      rxc_poison_s1 <= line_rx_poison;
    end
  end

  always @(posedge clk) begin
    if (line_rx_valid) rxc_data_s1 <= line_rx_data;
  end

  // Beat classification
  assign rxc_start_s1 = rxc_valid_s1 && rxc_sof_s1;
  assign rxc_cont_s1 = rxc_valid_s1 && !rxc_sof_s1 && rxc_in_flit_q;
  assign rxc_stray_s1 = rxc_valid_s1 && !rxc_sof_s1 && !rxc_in_flit_q;
  assign rxc_cut_s1 = rxc_start_s1 && rxc_in_flit_q;
  assign rxc_last_s1 = rxc_cont_s1 && (rxc_beat_q == LAST_BEAT);
  assign rxc_index_s1 = rxc_start_s1 ? {BEAT_W{1'b0}} : rxc_beat_q;

  // Write gate
  assign rxc_gate_valid = rxc_start_s1 && (rxc_data_s1[HDR_TYPE+:HDR_TYPE_W] == TYPE_PAYLOAD);
  assign rxc_gate_seq = rxc_data_s1[HDR_SEQ+:SEQ_W];
  assign rxc_gate_pass_s1 = rxc_gate_valid && rxo_gate_ok;

  // Header fields in result order
  assign rxc_hdr_fields_s1 = {
    rxc_data_s1[HDR_REQ_SEQ+:SEQ_W],
    rxc_data_s1[HDR_ACK+:SEQ_W],
    rxc_data_s1[HDR_SEQ+:SEQ_W],
    rxc_data_s1[HDR_REQ_KIND],
    rxc_data_s1[HDR_REQ_VALID],
    rxc_data_s1[HDR_INIT_SEEN],
    rxc_data_s1[HDR_TYPE+:HDR_TYPE_W]
  };

  // Header field of beat 0 and CRC field of the last beat read zero
  generate
    if (HDR_W < LINE_W) begin : g_wide_beat
      assign rxc_clean_s1 = rxc_start_s1 ? {rxc_data_s1[LINE_W-1:HDR_W], {HDR_W{1'b0}}} :
          rxc_last_s1 ? {{CRC_W{1'b0}}, rxc_data_s1[LAST_DATA_W-1:0]} : rxc_data_s1;
    end else begin : g_header_beat
      assign rxc_clean_s1 = rxc_start_s1 ? {LINE_W{1'b0}} :
          rxc_last_s1 ? {{CRC_W{1'b0}}, rxc_data_s1[LAST_DATA_W-1:0]} : rxc_data_s1;
    end
  endgenerate

  // Framing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_in_flit_q <= 1'b0;
      rxc_seen_sof_q <= 1'b0;
      rxc_beat_q <= {BEAT_W{1'b0}};
      rxc_written_q <= 1'b0;
      rxc_poisoned_q <= 1'b0;
      rxc_ev_stray_q <= 1'b0;
    end else begin
      if (rxc_start_s1) begin
        rxc_in_flit_q <= 1'b1;
        rxc_seen_sof_q <= 1'b1;
        rxc_beat_q <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
        rxc_written_q <= rxc_gate_pass_s1;
        rxc_poisoned_q <= rxc_poison_s1;
      end else if (rxc_cont_s1) begin
        rxc_in_flit_q <= !rxc_last_s1;
        rxc_beat_q <= rxc_beat_q + 1'b1;
        rxc_poisoned_q <= rxc_poisoned_q || rxc_poison_s1;
      end
      rxc_ev_stray_q <= rxc_stray_s1 && rxc_seen_sof_q;
    end
  end

  always @(posedge clk) begin
    if (rxc_start_s1) begin
      rxc_slot_q <= rxc_gate_seq[RX_W-1:0];
      rxc_hdr_q  <= rxc_hdr_fields_s1;
    end
  end

  // CRC state over full beats
  assign rxc_crc_start_s1 = rxc_start_s1 ? CRC_ONES : rxc_crc_q;

  acf_link_crc #(
      .DATA_W(LINE_W),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_crc_beat (
      .crc_in (rxc_crc_start_s1),
      .data_in(rxc_data_s1),
      .crc_out(rxc_crc_beat_s1)
  );

  acf_link_crc #(
      .DATA_W(LAST_DATA_W),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_crc_last (
      .crc_in (rxc_crc_q),
      .data_in(rxc_data_s1[LAST_DATA_W-1:0]),
      .crc_out(rxc_crc_last_s1)
  );

  always @(posedge clk) begin
    if (rxc_start_s1 || rxc_cont_s1) rxc_crc_q <= rxc_crc_beat_s1;
  end

  // Row pairs
  generate
    if (FLIT_BEATS == 2) begin : g_one_row
      assign rxc_row_s1 = {{(RX_ROW_W - RX_W) {1'b0}}, rxc_slot_q};
    end else begin : g_rows
      assign rxc_row_s1 = {rxc_slot_q, rxc_index_s1[BEAT_W-1:1]};
    end
  endgenerate

  always @(posedge clk) begin
    if ((rxc_start_s1 || rxc_cont_s1) && !rxc_index_s1[0]) rxc_even_q <= rxc_clean_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rxc_wr_valid_q <= 1'b0;
    else rxc_wr_valid_q <= rxc_cont_s1 && rxc_index_s1[0] && rxc_written_q;
  end

  always @(posedge clk) begin
    if (rxc_cont_s1 && rxc_index_s1[0]) begin
      rxc_wr_row_q  <= rxc_row_s1;
      rxc_wr_data_q <= {rxc_clean_s1, rxc_even_q};
    end
  end

  // Flit end. A cut flit's gate result is still in rxc_written_q here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rxc_end_s2 <= 1'b0;
    else rxc_end_s2 <= rxc_last_s1 || rxc_cut_s1;
  end

  always @(posedge clk) begin
    if (rxc_last_s1 || rxc_cut_s1) begin
      rxc_complete_s2 <= rxc_last_s1 && !rxc_poisoned_q && !rxc_poison_s1;
      rxc_written_s2 <= rxc_written_q;
      rxc_hdr_s2 <= rxc_hdr_q;
      rxc_crc_s2 <= rxc_crc_last_s1;
      rxc_crc_field_s2 <= rxc_data_s1[LINE_W-1:CRC_LO];
    end
  end

  // Verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rxc_res_valid_q <= 1'b0;
    else rxc_res_valid_q <= rxc_end_s2;
  end

  always @(posedge clk) begin
    if (rxc_end_s2) begin
      rxc_res_q[RES_GOOD] <= rxc_complete_s2 && ((rxc_crc_s2 ^ CRC_ONES) == rxc_crc_field_s2);
      rxc_res_q[RES_WRITTEN] <= rxc_written_s2;
      rxc_res_q[RES_W-1:RES_TYPE] <= rxc_hdr_s2;
    end
  end

  assign rxc_wr_valid = rxc_wr_valid_q;
  assign rxc_wr_row = rxc_wr_row_q;
  assign rxc_wr_data = rxc_wr_data_q;
  assign rxc_res_valid = rxc_res_valid_q;
  assign rxc_res = rxc_res_q;
  assign rxc_ev_stray = rxc_ev_stray_q;

endmodule
