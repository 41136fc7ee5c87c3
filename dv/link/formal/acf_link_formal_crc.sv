// Proof harness: the flit CRC catches one flipped bit in every beat
module acf_link_formal_crc #(
    parameter integer LINE_W = 32,
    parameter integer FLIT_BEATS = 2,
    parameter integer SEQ_W = 4,
    parameter integer TX_FLITS = 4,
    parameter integer RX_FLITS = 4,
    parameter integer CRC_W = 8,
    parameter [63:0] CRC_POLY = 64'h07
) (
    flit,
    flip_valid,
    flip_bit
);

  `include "acf_link_defs.vh"

  localparam integer BIT_W = acf_link_clog2(LINE_W);
  localparam [CRC_W-1:0] CRC_ONES = {CRC_W{1'b1}};

  input logic [FLIT_W-1:0] flit;
  input logic [FLIT_BEATS-1:0] flip_valid;
  input logic [FLIT_BEATS*BIT_W-1:0] flip_bit;

  // Sender: CRC over every beat but the last one's CRC field, which then
  // takes the inverted result, as in the transmit scheduler
  logic [CRC_W-1:0] send_crc[0:FLIT_BEATS-1];
  logic [CRC_W-1:0] send_last;
  logic [FLIT_W-1:0] sent;

  for (genvar b = 0; b < FLIT_BEATS - 1; b++) begin : g_send
    acf_link_crc #(
        .DATA_W(LINE_W),
        .CRC_W(CRC_W),
        .CRC_POLY(CRC_POLY)
    ) u_crc (
        .crc_in (b == 0 ? CRC_ONES : send_crc[b-1]),
        .data_in(flit[b*LINE_W+:LINE_W]),
        .crc_out(send_crc[b])
    );
  end

  acf_link_crc #(
      .DATA_W(LAST_DATA_W),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_send_last (
      .crc_in (send_crc[FLIT_BEATS-2]),
      .data_in(flit[FLIT_W-LINE_W+:LAST_DATA_W]),
      .crc_out(send_last)
  );

  assign sent = {~send_last, flit[FLIT_W-CRC_W-1:0]};

  // Line: at most one flipped bit per beat
  logic [FLIT_W-1:0] error;
  logic [FLIT_W-1:0] received;

  always_comb begin
    error = '0;
    for (int b = 0; b < FLIT_BEATS; b++) begin
      if (flip_valid[b]) error[b*LINE_W+flip_bit[b*BIT_W+:BIT_W]] = 1'b1;
    end
  end

  assign received = sent ^ error;

  // Receiver: the same chain, compared with the CRC field as in the receive
  // check
  logic [CRC_W-1:0] check_crc[0:FLIT_BEATS-1];
  logic [CRC_W-1:0] check_last;
  logic match;

  for (genvar b = 0; b < FLIT_BEATS - 1; b++) begin : g_check
    acf_link_crc #(
        .DATA_W(LINE_W),
        .CRC_W(CRC_W),
        .CRC_POLY(CRC_POLY)
    ) u_crc (
        .crc_in (b == 0 ? CRC_ONES : check_crc[b-1]),
        .data_in(received[b*LINE_W+:LINE_W]),
        .crc_out(check_crc[b])
    );
  end

  acf_link_crc #(
      .DATA_W(LAST_DATA_W),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_check_last (
      .crc_in (check_crc[FLIT_BEATS-2]),
      .data_in(received[FLIT_W-LINE_W+:LAST_DATA_W]),
      .crc_out(check_last)
  );

  assign match = (check_last ^ CRC_ONES) == received[FLIT_W-1-:CRC_W];

  always_comb begin
    for (int b = 0; b < FLIT_BEATS; b++) begin
      assume (flip_bit[b*BIT_W+:BIT_W] < LINE_W);
    end
    assert (match == (error == '0));
  end

endmodule
