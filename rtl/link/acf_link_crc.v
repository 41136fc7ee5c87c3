// CRC update over one data word, as a constant XOR matrix. The state after
// feeding data_in (byte 0 first, each byte from its top bit) to a non-reflected
// CRC register that starts at crc_in is linear in both, so every output bit is
// the parity of a fixed mask over crc_in and data_in. The masks are computed at
// elaboration from powers of x modulo the polynomial.
module acf_link_crc #(
    parameter integer DATA_W = 320,
    parameter integer CRC_W = 64,
    parameter [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693
) (
    crc_in,
    data_in,
    crc_out
);

  input wire [CRC_W-1:0] crc_in;
  input wire [DATA_W-1:0] data_in;
  output wire [CRC_W-1:0] crc_out;

  localparam integer MASK_W = CRC_W + DATA_W;
  localparam [CRC_W-1:0] POLY = CRC_POLY[CRC_W-1:0];

  function [CRC_W-1:0] times_x;
    input [CRC_W-1:0] value;
    begin
      times_x = {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? POLY : {CRC_W{1'b0}});
    end
  endfunction

  // Mask of the inputs feeding the output bit picked by the one-hot select.
  // A data bit with s bits fed after it adds x^(CRC_W+s), and crc_in bit b
  // adds x^(b+DATA_W), both mod the polynomial. Mask bits [CRC_W-1:0] select
  // crc_in, the rest data_in.
  function [MASK_W-1:0] crc_mask;
    input [CRC_W-1:0] select;
    reg [CRC_W-1:0] power;
    integer s;
    integer t;
    integer b;
    begin
      crc_mask = {MASK_W{1'b0}};

      // data bits, last fed first
      power = POLY;
      for (s = 0; s < DATA_W; s = s + 1) begin
        t = DATA_W - 1 - s;
        crc_mask[CRC_W+(t/8)*8+7-(t%8)] = |(power & select);
        power = times_x(power);
      end

      // state bits
      power = {{(CRC_W - 1) {1'b0}}, 1'b1};
      for (s = 0; s < DATA_W; s = s + 1) power = times_x(power);
      for (b = 0; b < CRC_W; b = b + 1) begin
        crc_mask[b] = |(power & select);
        power = times_x(power);
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < CRC_W; j = j + 1) begin : g_bit
      localparam [CRC_W-1:0] SELECT = {{(CRC_W - 1) {1'b0}}, 1'b1} << j;
      localparam [MASK_W-1:0] MASK = crc_mask(SELECT);
      assign crc_out[j] = ^(crc_in & MASK[CRC_W-1:0]) ^ ^(data_in & MASK[MASK_W-1:CRC_W]);
    end
  endgenerate

endmodule
