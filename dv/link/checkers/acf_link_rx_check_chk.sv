// Assertions bound into every acf_link_rx_check instance
module acf_link_rx_check_chk #(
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
  input logic clk;
  input logic rst_n;
  input logic line_rx_valid;
  input logic line_rx_sof;
  input logic [LINE_W-1:0] line_rx_data;
  input logic line_rx_poison;
  input logic rxc_gate_valid;
  input logic [SEQ_W-1:0] rxc_gate_seq;
  input logic rxo_gate_ok;
  input logic rxc_wr_valid;
  input logic [RX_ROW_W-1:0] rxc_wr_row;
  input logic [OUT_W-1:0] rxc_wr_data;
  input logic rxc_res_valid;
  input logic [RES_W-1:0] rxc_res;
  input logic rxc_ev_stray;

  localparam int FLIGHT = 8;

  // Own view of the beat register and of the framing
  logic beat_valid;
  logic beat_sof;
  logic [HDR_TYPE_W-1:0] beat_type;
  logic [SEQ_W-1:0] beat_seq;
  logic in_flit;
  logic seen_sof;
  int beat_count;
  logic flit_end;
  logic stray_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_sof   <= 1'b0;
    end else begin
      beat_valid <= line_rx_valid;
      beat_sof   <= line_rx_sof;
    end
  end

  always_ff @(posedge clk) begin
    beat_type <= line_rx_data[HDR_TYPE+:HDR_TYPE_W];
    beat_seq  <= line_rx_data[HDR_SEQ+:SEQ_W];
  end

  assign flit_end = beat_valid && in_flit && (beat_sof || beat_count == FLIT_BEATS - 1);
  assign stray_counted = beat_valid && !beat_sof && !in_flit && seen_sof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flit <= 1'b0;
      seen_sof <= 1'b0;
      beat_count <= 0;
    end else if (beat_valid && beat_sof) begin
      in_flit <= 1'b1;
      seen_sof <= 1'b1;
      beat_count <= 1;
    end else if (beat_valid && in_flit) begin
      in_flit <= beat_count != FLIT_BEATS - 1;
      beat_count <= beat_count + 1;
    end
  end

  // Gate of the flit whose rows are being written, and the rows it wrote
  logic gated;
  logic [RX_W-1:0] gated_slot;
  logic [ROWS_PER_FLIT-1:0] rows_done;
  int wr_index;

  logic [ROWS_PER_FLIT-1:0] last_row;

  assign wr_index = int'(rxc_wr_row) % ROWS_PER_FLIT;
  assign last_row = rxc_wr_valid ? ROWS_PER_FLIT'(1) << wr_index : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated <= 1'b0;
      rows_done <= '0;
    end else if (beat_valid && beat_sof) begin
      gated <= rxc_gate_valid && rxo_gate_ok;
      gated_slot <= rxc_gate_seq[RX_W-1:0];
      rows_done <= '0;
    end else if (rxc_wr_valid) begin
      rows_done[wr_index] <= 1'b1;
    end
  end

  // Started flits awaiting their result, oldest first
  logic flight_written[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_written.delete();
    end else begin
      if (rxc_res_valid && flight_written.size() != 0) void'(flight_written.pop_front());
      if (beat_valid && beat_sof) flight_written.push_back(rxc_gate_valid && rxo_gate_ok);
    end
  end

  // Write gate
  a_gate_exactly_beat0_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_gate_valid == (beat_valid && beat_sof && beat_type == TYPE_PAYLOAD));

  a_gate_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_gate_valid |-> rxc_gate_seq == beat_seq);

  // Row writes
  a_write_gated_only :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_wr_valid |-> gated);

  a_write_gated_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_wr_valid |-> int'(rxc_wr_row) / ROWS_PER_FLIT == int'(gated_slot));

  a_write_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_wr_valid |-> !rows_done[wr_index]);

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_wr_valid |-> (rows_done & ((1 << wr_index) - 1)) == (1 << wr_index) - 1);

  // Results, one per flit started and three cycles after its end
  a_result_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) flit_end |-> ##2 rxc_res_valid);

  a_no_result_without_end :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_res_valid |-> $past(
      flit_end, 2
  ) && $past(
      rst_n, 2
  ));

  a_result_has_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_res_valid |-> flight_written.size() != 0);

  a_result_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_res_valid && flight_written.size() != 0 |-> rxc_res[RES_WRITTEN] == flight_written[0]);

  a_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) flight_written.size() <= FLIGHT);

  a_good_result_complete :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_res_valid && rxc_res[RES_GOOD] |-> $past(
      flit_end && !beat_sof, 2
  ));

  a_good_written_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    flit_end && !beat_sof && gated |-> ##1 (rows_done | last_row) == '1);

  // Stray beats
  a_stray_event :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_ev_stray == $past(stray_counted));

  // Written rows leave the header and CRC fields zero
  a_header_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_wr_valid && wr_index == 0 |-> rxc_wr_data[HDR_W-1:0] == '0);

  a_crc_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxc_wr_valid && wr_index == ROWS_PER_FLIT - 1 |-> rxc_wr_data[OUT_W-1-:CRC_W] == '0);

  c_cut_written :
  cover property (@(posedge clk) disable iff (!rst_n)
    rxc_res_valid && rxc_res[RES_WRITTEN] && !rxc_res[RES_GOOD]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rxc_res_valid ##(FLIT_BEATS) rxc_res_valid);

  c_gate_and_write :
  cover property (@(posedge clk) disable iff (!rst_n) rxc_gate_valid && rxc_wr_valid);

endmodule

bind acf_link_rx_check acf_link_rx_check_chk #(
    .LINE_W(LINE_W),
    .FLIT_BEATS(FLIT_BEATS),
    .SEQ_W(SEQ_W),
    .TX_FLITS(TX_FLITS),
    .RX_FLITS(RX_FLITS),
    .CRC_W(CRC_W),
    .CRC_POLY(CRC_POLY)
) u_rx_check_chk (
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
