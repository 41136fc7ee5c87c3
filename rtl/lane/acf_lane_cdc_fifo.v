// Clock-crossing FIFO of delivered beats, from the PHY receive clock into clk.
// Each side keeps a binary pointer and a registered gray copy of it, which the
// other side takes through the bit synchronizer. The write side flags full
// from its pointer and the synchronized read pointer, and the read side takes
// an entry whenever the synchronized write pointer shows one, into the RAM's
// read register that holds the output beat.
module acf_lane_cdc_fifo #(
    parameter integer WIDTH = 353,
    parameter integer DEPTH = 16
) (
    wr_clk,
    wr_rst_n,
    wr_en,
    wr_data,
    wr_full,
    rd_clk,
    rd_rst_n,
    rd_valid,
    rd_data
);

  function integer fifo_clog2;
    input integer value;
    integer rem;
    begin
      rem = value - 1;
      fifo_clog2 = 0;
      while (rem > 0) begin
        fifo_clog2 = fifo_clog2 + 1;
        rem = rem >> 1;
      end
      if (fifo_clog2 == 0) fifo_clog2 = 1;
    end
  endfunction

  localparam integer ADDR_W = fifo_clog2(DEPTH);
  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] LEVEL_FULL = DEPTH[PTR_W-1:0];
  localparam [PTR_W-1:0] LEVEL_ONE_FREE = LEVEL_FULL - PTR_ONE;

  // Write side, in the PHY receive clock. Each side's reset asserts and
  // releases in its own clock. The read side must enter reset no later than
  // the write side and leave it while the write side is still in it, so that
  // it never takes a write pointer that the write side has cleared.
  input wire wr_clk;
  input wire wr_rst_n;
  input wire wr_en;
  input wire [WIDTH-1:0] wr_data;
  output wire wr_full;

  // Read side, in clk
  input wire rd_clk;
  input wire rd_rst_n;
  output wire rd_valid;
  output wire [WIDTH-1:0] rd_data;

  // Pointers
  reg [PTR_W-1:0] fifo_wr_bin_q;
  reg [PTR_W-1:0] fifo_wr_gray_q;
  reg fifo_full_q;
  reg fifo_no_room_q;
  wire [PTR_W-1:0] fifo_rd_gray_sync;
  reg [PTR_W-1:0] fifo_rd_bin_q;
  reg [PTR_W-1:0] fifo_rd_gray_q;
  reg fifo_rd_valid_q;
  wire [PTR_W-1:0] fifo_wr_gray_sync;

  // Write pointer and level as the write side sees it
  reg [PTR_W-1:0] fifo_rd_sync_bin;
  integer bit_index;

  always @(*) begin
    fifo_rd_sync_bin[PTR_W-1] = fifo_rd_gray_sync[PTR_W-1];
    for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      fifo_rd_sync_bin[bit_index] = fifo_rd_sync_bin[bit_index+1] ^ fifo_rd_gray_sync[bit_index];
    end
  end

  wire fifo_wr_take = wr_en & ~fifo_no_room_q;
  wire [PTR_W-1:0] fifo_wr_bin_next = fifo_wr_take ? fifo_wr_bin_q + PTR_ONE : fifo_wr_bin_q;
  wire [PTR_W-1:0] fifo_wr_level_next = fifo_wr_bin_next - fifo_rd_sync_bin;

  // The writer registers its write from the full flag of the cycle before,
  // so wr_full rises while one entry is still free, and that entry takes the
  // write already under way. A write into a FIFO with no free entry is
  // dropped. Both flags are high in reset.
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      fifo_wr_bin_q  <= {PTR_W{1'b0}};
      fifo_wr_gray_q <= {PTR_W{1'b0}};
      fifo_full_q    <= 1'b1;
      fifo_no_room_q    <= 1'b1;
    end else begin
      fifo_wr_bin_q  <= fifo_wr_bin_next;
      fifo_wr_gray_q <= fifo_wr_bin_next ^ (fifo_wr_bin_next >> 1);
      fifo_full_q    <= fifo_wr_level_next >= LEVEL_ONE_FREE;
      fifo_no_room_q    <= fifo_wr_level_next == LEVEL_FULL;
    end
  end

  assign wr_full = fifo_full_q;

  acf_sync_bit #(
      .WIDTH(PTR_W)
  ) u_rd_gray_sync (
      .clk(wr_clk),
      .rst_n(wr_rst_n),
      .d(fifo_rd_gray_q),
      .q(fifo_rd_gray_sync)
  );

  // Read pointer and output valid
  wire fifo_rd_take = fifo_rd_gray_q != fifo_wr_gray_sync;
  wire [PTR_W-1:0] fifo_rd_bin_next = fifo_rd_take ? fifo_rd_bin_q + PTR_ONE : fifo_rd_bin_q;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      fifo_rd_bin_q   <= {PTR_W{1'b0}};
      fifo_rd_gray_q  <= {PTR_W{1'b0}};
      fifo_rd_valid_q <= 1'b0;
    end else begin
      fifo_rd_bin_q   <= fifo_rd_bin_next;
      fifo_rd_gray_q  <= fifo_rd_bin_next ^ (fifo_rd_bin_next >> 1);
      fifo_rd_valid_q <= fifo_rd_take;
    end
  end

  assign rd_valid = fifo_rd_valid_q;

  acf_sync_bit #(
      .WIDTH(PTR_W)
  ) u_wr_gray_sync (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .d(fifo_wr_gray_q),
      .q(fifo_wr_gray_sync)
  );

  // Storage
  acf_ram_2clk #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .wr_clk (wr_clk),
      .wr_en  (fifo_wr_take),
      .wr_addr(fifo_wr_bin_q[ADDR_W-1:0]),
      .wr_data(wr_data),
      .rd_clk (rd_clk),
      .rd_en  (fifo_rd_take),
      .rd_addr(fifo_rd_bin_q[ADDR_W-1:0]),
      .rd_data(rd_data)
  );

endmodule
