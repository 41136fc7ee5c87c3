// One-read one-write RAM with a registered read port.
// Arrays over MACRO_MIN_BITS are tiled from 128x64 register-file macros,
// in banks of 128 rows where deeper, and smaller ones are flops. Read and
// write of one row in one cycle return the old contents. Contents are not
// reset.
module acf_ram_1r1w #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 128,
    parameter integer ADDR_W = 7,
    parameter integer MACRO_MIN_BITS = 4096
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer MACRO_ROWS = 128;
  localparam integer MACRO_BITS = 64;
  localparam integer MACRO_ADDR_W = 7;
  localparam integer COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam USE_MACRO = ((WIDTH * DEPTH) > MACRO_MIN_BITS) && (DEPTH <= MACRO_ROWS);
  localparam USE_BANKS = ((WIDTH * DEPTH) > MACRO_MIN_BITS) && (DEPTH > MACRO_ROWS);
  localparam integer BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam integer BANK_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

  generate
    if (USE_BANKS) begin : g_banks
      // Rows above 128 go to further banks of macro columns. The bank of a
      // read is registered with the address, so the data still comes one
      // cycle after the read.
      wire [COLS*MACRO_BITS-1:0] wr_data_cols;
      wire [BANKS*COLS*MACRO_BITS-1:0] rd_data_banks;
      wire [MACRO_ADDR_W-1:0] row_wr;
      wire [MACRO_ADDR_W-1:0] row_rd;
      wire [BANK_W-1:0] bank_wr;
      wire [BANK_W-1:0] bank_rd;
      reg [BANK_W-1:0] bank_rd_q;

      assign wr_data_cols = {{(COLS * MACRO_BITS - WIDTH) {1'b0}}, wr_data};
      assign row_wr = wr_addr[MACRO_ADDR_W-1:0];
      assign row_rd = rd_addr[MACRO_ADDR_W-1:0];
      assign bank_wr = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign bank_rd = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_data = rd_data_banks[bank_rd_q*COLS*MACRO_BITS+:WIDTH];

      always @(posedge clk) begin
        if (rd_en) bank_rd_q <= bank_rd;
      end

      genvar bank;
      genvar col;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire wr_en_bank;
        wire rd_en_bank;
        assign wr_en_bank = wr_en && (bank_wr == bank);
        assign rd_en_bank = rd_en && (bank_rd == bank);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(rd_en_bank),
              .wen_in(wr_en_bank),
              .raddr_in(row_rd),
              .waddr_in(row_wr),
              .wdata_in(wr_data_cols[col*MACRO_BITS+:MACRO_BITS]),
              .wmask_in({MACRO_BITS{1'b1}}),
              .rdata_out(rd_data_banks[(bank*COLS+col)*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end else if (USE_MACRO) begin : g_macro
      wire [COLS*MACRO_BITS-1:0] wr_data_padded;
      wire [COLS*MACRO_BITS-1:0] rd_data_padded;
      wire [MACRO_ADDR_W-1:0] wr_addr_macro;
      wire [MACRO_ADDR_W-1:0] rd_addr_macro;

      assign wr_data_padded = {{(COLS * MACRO_BITS - WIDTH) {1'b0}}, wr_data};
      assign wr_addr_macro  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign rd_addr_macro  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign rd_data        = rd_data_padded[WIDTH-1:0];

      // Spare columns of the last macro are written as zero and never read
      wire unused_spare;
      assign unused_spare = ^rd_data_padded;

      genvar col;
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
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

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en) rd_data_q <= mem[rd_addr];
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
