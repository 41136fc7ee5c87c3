// Assertions bound into every acf_lane_cdc_fifo instance
module acf_lane_cdc_fifo_chk #(
    parameter integer WIDTH = 353,
    parameter integer DEPTH = 16,
    parameter integer PTR_W = 5
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic wr_full,
    input logic rd_valid,
    input logic [WIDTH-1:0] rd_data,
    input logic fifo_wr_take,
    input logic fifo_rd_take,
    input logic [PTR_W-1:0] fifo_wr_bin_q,
    input logic [PTR_W-1:0] fifo_wr_gray_q,
    input logic [PTR_W-1:0] fifo_rd_bin_q,
    input logic [PTR_W-1:0] fifo_rd_gray_q,
    input logic [PTR_W-1:0] fifo_rd_gray_sync
);

  localparam int ADDR_W = PTR_W - 1;

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  // Entries held, from the true pointers of both sides. In simulation either
  // side may read the other's register, and the synchronized copies only lag.
  logic [PTR_W-1:0] level;
  logic [PTR_W-1:0] wr_view_level;
  logic both_out_of_reset;

  assign level = fifo_wr_bin_q - fifo_rd_bin_q;
  assign wr_view_level = fifo_wr_bin_q - gray_to_bin(fifo_rd_gray_sync);
  assign both_out_of_reset = wr_rst_n && rd_rst_n;

  // Shadow copy of every entry, taken at its write
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [ADDR_W-1:0] rd_addr_q;

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && fifo_wr_take) shadow[fifo_wr_bin_q[ADDR_W-1:0]] <= wr_data;
  end

  always_ff @(posedge rd_clk) rd_addr_q <= fifo_rd_bin_q[ADDR_W-1:0];

  // Entries written while both sides were out of reset and not yet taken.
  // The write side marks an entry, the read side clears it as it takes it,
  // and a reset of either side clears them all.
  logic [DEPTH-1:0] entry_ready;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) entry_ready <= '0;
    else if (fifo_wr_take) entry_ready[fifo_wr_bin_q[ADDR_W-1:0]] <= rd_rst_n;
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) entry_ready <= '0;
    else if (fifo_rd_take) entry_ready[fifo_rd_bin_q[ADDR_W-1:0]] <= 1'b0;
  end

  // Gray pointers
  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $countones(
      fifo_wr_gray_q ^ $past(fifo_wr_gray_q)
  ) <= 1);

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $countones(
      fifo_rd_gray_q ^ $past(fifo_rd_gray_q)
  ) <= 1);

  a_wr_gray_of_bin :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    fifo_wr_gray_q == (fifo_wr_bin_q ^ (fifo_wr_bin_q >> 1)));

  a_rd_gray_of_bin :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    fifo_rd_gray_q == (fifo_rd_bin_q ^ (fifo_rd_bin_q >> 1)));

  // Writes: a write comes only in a cycle after wr_full was low, or while it
  // is low, and always finds a free entry
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_en |-> !wr_full || !$past(wr_full));

  a_write_taken :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_en |-> fifo_wr_take);

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!both_out_of_reset) level <= DEPTH);

  a_full_flag :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $past(
      wr_rst_n
  ) |-> wr_full == (PTR_W'(fifo_wr_bin_q - gray_to_bin(
      $past(fifo_rd_gray_sync)
  )) >= DEPTH - 1));

  a_wr_view_conservative :
  assert property (@(posedge wr_clk) disable iff (!both_out_of_reset) wr_view_level >= level);

  // Reads
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!both_out_of_reset) fifo_rd_take |-> level != 0);

  a_valid_after_read :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $past(
      rd_rst_n
  ) |-> rd_valid == $past(
      fifo_rd_take
  ));

  // Resets. The read side enters reset no later than the write side and
  // leaves it first. The write side follows a release through its
  // synchronizer, so it may still be in reset for up to three of its edges
  // after the read side has left.
  a_rd_reset_covers_wr :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !rd_rst_n || !$past(
      rd_rst_n
  ) || !$past(
      rd_rst_n, 2
  ) || !$past(
      rd_rst_n, 3
  ));

  a_wr_leaves_after_rd :
  assert property (@(posedge wr_clk) $rose(wr_rst_n) |-> rd_rst_n);

  // A flop that starts in reset, with no falling edge of its reset, is reset
  // only at the first clock edge, so the check starts after it
  logic rd_started;

  initial rd_started = 1'b0;

  always @(posedge rd_clk) rd_started <= 1'b1;

  a_valid_low_in_reset :
  assert property (@(posedge rd_clk) rd_started && !(wr_rst_n && rd_rst_n) |-> !rd_valid);

  a_take_written_entry :
  assert property (@(posedge rd_clk) rd_started && fifo_rd_take |-> entry_ready[fifo_rd_bin_q[
      ADDR_W-1:0
  ]]);

  a_entry_unchanged :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid |-> rd_data == shadow[rd_addr_q]);

  // Cases the tests must reach
  c_full :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_full && wr_en);

  c_write_in_rd_reset :
  cover property (@(posedge wr_clk) wr_rst_n && !rd_rst_n && wr_en);

  c_write_first_cycle :
  cover property (@(posedge wr_clk) $rose(wr_rst_n) ##2 wr_en);

endmodule

bind acf_lane_cdc_fifo acf_lane_cdc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_cdc_fifo_chk (
    .wr_clk(wr_clk),
    .wr_rst_n(wr_rst_n),
    .rd_clk(rd_clk),
    .rd_rst_n(rd_rst_n),
    .wr_en(wr_en),
    .wr_data(wr_data),
    .wr_full(wr_full),
    .rd_valid(rd_valid),
    .rd_data(rd_data),
    .fifo_wr_take(fifo_wr_take),
    .fifo_rd_take(fifo_rd_take),
    .fifo_wr_bin_q(fifo_wr_bin_q),
    .fifo_wr_gray_q(fifo_wr_gray_q),
    .fifo_rd_bin_q(fifo_rd_bin_q),
    .fifo_rd_gray_q(fifo_rd_gray_q),
    .fifo_rd_gray_sync(fifo_rd_gray_sync)
);
