// Two-clock RAM: one write port in wr_clk and one registered read port in
// rd_clk. Arrays of MACRO_MIN_ROWS rows or more (up to 128) are tiled from
// 128x64 register-file macros, which have a clock per port, and the others
// are flops. The user never reads a row in the cycles in which it is written.
// Contents are not reset.
//
// A 64-bit column of flops costs about 35 um2 a row with its write enable and
// read multiplexer, against 275 um2 for a macro (465 um2 with its placement
// halo), so macros are smaller from about 14 rows.
module acf_ram_2clk #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 128,
    parameter integer ADDR_W = 7,
    parameter integer MACRO_MIN_ROWS = 16
) (
    input  wire              wr_clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer MACRO_ROWS = 128;
  localparam integer MACRO_BITS = 64;
  localparam integer MACRO_ADDR_W = 7;
  localparam integer COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam USE_MACRO = (DEPTH >= MACRO_MIN_ROWS) && (DEPTH <= MACRO_ROWS);

  generate
    if (USE_MACRO) begin : g_macro
      wire [COLS*MACRO_BITS-1:0] wr_data_padded;
      // Spare columns of the last macro are written as zero and never read
      // verilator lint_off UNUSEDSIGNAL
      wire [COLS*MACRO_BITS-1:0] rd_data_padded;
      // verilator lint_on UNUSEDSIGNAL
      wire [MACRO_ADDR_W-1:0] wr_addr_macro;
      wire [MACRO_ADDR_W-1:0] rd_addr_macro;

      assign wr_data_padded = {{(COLS * MACRO_BITS - WIDTH) {1'b0}}, wr_data};
      assign wr_addr_macro  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign rd_addr_macro  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign rd_data        = rd_data_padded[WIDTH-1:0];

      genvar col;
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk(rd_clk),
            .wclk(wr_clk),
            .ren_in(rd_en),
            .wen_in(wr_en),
            .raddr_in(rd_addr_macro),
            .waddr_in(wr_addr_macro),
            .wdata_in(wr_data_padded[col*MACRO_BITS+:MACRO_BITS]),
            .wmask_in({MACRO_BITS{1'b1}}),
            .rdata_out(rd_data_padded[col*MACRO_BITS+:MACRO_BITS])
        );
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge wr_clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      // A row is read only well after it was written, so the path from the
      // array is bounded by a maximum delay rather than timed against either
      // clock.
      always @(posedge rd_clk) begin
        if (rd_en) rd_data_q <= mem[rd_addr];
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
