// Lane remap and receive FIFO, original and mutant on shared inputs
module m77_harness (
    clk,
    rx_rst_n,
    phy_rx_clk,
    phy_rst_n,
    aln_word,
    aln_err,
    aln_label,
    aln_good_marker,
    dsk_aligned,
    dsk_marker_beat,
    dsk_restart,
    rxs_erase
);

  // Default build
  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 2048;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  localparam integer LEFT_W = acf_lane_clog2(UNDECODABLE_WINDOW + 1);
  localparam integer MACRO_BITS = 64;

  input wire clk;
  input wire rx_rst_n;
  input wire phy_rx_clk;
  input wire phy_rst_n;
  input wire [PHY_W-1:0] aln_word;
  input wire [PHYS_LANES-1:0] aln_err;
  input wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  input wire [PHYS_LANES-1:0] aln_good_marker;
  input wire [PHYS_LANES-1:0] dsk_aligned;
  input wire dsk_marker_beat;
  input wire dsk_restart;
  input wire [DATA_LANES-1:0] rxs_erase;

  // Remap outputs
  wire gold_wr_en;
  wire gate_wr_en;
  wire [FIFO_W-1:0] gold_wr_data;
  wire [FIFO_W-1:0] gate_wr_data;
  wire gold_check_beat;
  wire gate_check_beat;
  wire gold_beat;
  wire gate_beat;
  wire [ERASED_W-1:0] gold_erased;
  wire [ERASED_W-1:0] gate_erased;
  wire gold_undecodable;
  wire gate_undecodable;
  wire gold_no_framing;
  wire gate_no_framing;
  wire gold_overflow;
  wire gate_overflow;
  wire gold_conflict;
  wire gate_conflict;
  wire gold_framing_lost;
  wire gate_framing_lost;
  wire gold_framing_source;
  wire gate_framing_source;
  wire gold_framing_up;
  wire gate_framing_up;

  // FIFO outputs
  wire gold_full;
  wire gate_full;
  wire gold_rd_valid;
  wire gate_rd_valid;
  wire [FIFO_W-1:0] gold_rd_data;
  wire [FIFO_W-1:0] gate_rd_data;

  // Cut registers
  wire gold_wr_q;
  wire gate_wr_q;
  wire gold_open_q;
  wire gate_open_q;
  wire gold_stop_q;
  wire gate_stop_q;
  wire gold_good_since_q;
  wire gate_good_since_q;
  wire [LEFT_W-1:0] gold_left_q;
  wire [LEFT_W-1:0] gate_left_q;
  wire [FIFO_PTR_W-1:0] gold_wr_bin_q;
  wire [FIFO_PTR_W-1:0] gate_wr_bin_q;
  wire gold_no_room_q;
  wire gate_no_room_q;
  wire [FIFO_PTR_W-1:0] gold_rd_bin_q;
  wire [FIFO_PTR_W-1:0] gate_rd_bin_q;
  wire [FIFO_PTR_W-1:0] gold_rd_gray_q;
  wire [FIFO_PTR_W-1:0] gate_rd_gray_q;

  // Storage macro that holds the start flag (bit 32 of column 5)
  wire [MACRO_BITS-1:0] gold_read_q;
  wire [MACRO_BITS-1:0] gate_read_q;
  wire [MACRO_BITS-1:0] gold_row[0:FIFO_DEPTH-1];
  wire [MACRO_BITS-1:0] gate_row[0:FIFO_DEPTH-1];

  // Original
  gold_acf_lane_remap gold_remap (
      .clk(phy_rx_clk),
      .rst_n(phy_rst_n),
      .aln_word(aln_word),
      .aln_err(aln_err),
      .aln_label(aln_label),
      .aln_good_marker(aln_good_marker),
      .dsk_aligned(dsk_aligned),
      .dsk_marker_beat(dsk_marker_beat),
      .dsk_restart(dsk_restart),
      .rxs_erase(rxs_erase),
      .fifo_full(gold_full),
      .rmp_wr_en(gold_wr_en),
      .rmp_wr_data(gold_wr_data),
      .rmp_check_beat(gold_check_beat),
      .rmp_beat(gold_beat),
      .rmp_erased(gold_erased),
      .rmp_undecodable(gold_undecodable),
      .rmp_no_framing(gold_no_framing),
      .rmp_overflow(gold_overflow),
      .rmp_conflict(gold_conflict),
      .rmp_framing_lost(gold_framing_lost),
      .rmp_framing_source(gold_framing_source),
      .rmp_framing_up(gold_framing_up),
      .rmp_wr_q(gold_wr_q),
      .rmp_open_q(gold_open_q),
      .rmp_stop_q(gold_stop_q),
      .rmp_good_since_q(gold_good_since_q),
      .rmp_left_q(gold_left_q)
  );

  gold_acf_lane_cdc_fifo gold_fifo (
      .wr_clk(phy_rx_clk),
      .wr_rst_n(phy_rst_n),
      .wr_en(gold_wr_en),
      .wr_data(gold_wr_data),
      .wr_full(gold_full),
      .rd_clk(clk),
      .rd_rst_n(rx_rst_n),
      .rd_valid(gold_rd_valid),
      .rd_data(gold_rd_data),
      .fifo_wr_bin_q(gold_wr_bin_q),
      .fifo_no_room_q(gold_no_room_q),
      .fifo_rd_bin_q(gold_rd_bin_q),
      .fifo_rd_gray_q(gold_rd_gray_q),
      .\u_ram.g_macro.g_col[5].u_macro.mem[0] (gold_row[0]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[1] (gold_row[1]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[2] (gold_row[2]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[3] (gold_row[3]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[4] (gold_row[4]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[5] (gold_row[5]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[6] (gold_row[6]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[7] (gold_row[7]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[8] (gold_row[8]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[9] (gold_row[9]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[10] (gold_row[10]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[11] (gold_row[11]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[12] (gold_row[12]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[13] (gold_row[13]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[14] (gold_row[14]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[15] (gold_row[15]),
      .\u_ram.g_macro.g_col[5].u_macro.rdata_out (gold_read_q)
  );

  // Mutant. Its control registers are cut, so its logic reads the original's
  // registers and merges with the original wherever the two are the same. Each
  // of its own registers is asserted equal to the one it stands in for, which
  // keeps the cut sound.
  gate_acf_lane_remap gate_remap (
      .clk(phy_rx_clk),
      .rst_n(phy_rst_n),
      .aln_word(aln_word),
      .aln_err(aln_err),
      .aln_label(aln_label),
      .aln_good_marker(aln_good_marker),
      .dsk_aligned(dsk_aligned),
      .dsk_marker_beat(dsk_marker_beat),
      .dsk_restart(dsk_restart),
      .rxs_erase(rxs_erase),
      .fifo_full(gold_full),
      .rmp_wr_en(gate_wr_en),
      .rmp_wr_data(gate_wr_data),
      .rmp_check_beat(gate_check_beat),
      .rmp_beat(gate_beat),
      .rmp_erased(gate_erased),
      .rmp_undecodable(gate_undecodable),
      .rmp_no_framing(gate_no_framing),
      .rmp_overflow(gate_overflow),
      .rmp_conflict(gate_conflict),
      .rmp_framing_lost(gate_framing_lost),
      .rmp_framing_source(gate_framing_source),
      .rmp_framing_up(gate_framing_up),
      .rmp_wr_q(gate_wr_q),
      .rmp_open_q(gate_open_q),
      .rmp_stop_q(gate_stop_q),
      .rmp_good_since_q(gate_good_since_q),
      .rmp_left_q(gate_left_q),
      .\rmp_wr_q.i (gold_wr_q),
      .\rmp_open_q.i (gold_open_q),
      .\rmp_stop_q.i (gold_stop_q),
      .\rmp_good_since_q.i (gold_good_since_q),
      .\rmp_left_q.i (gold_left_q)
  );

  gate_acf_lane_cdc_fifo gate_fifo (
      .wr_clk(phy_rx_clk),
      .wr_rst_n(phy_rst_n),
      .wr_en(gate_wr_en),
      .wr_data(gate_wr_data),
      .wr_full(gate_full),
      .rd_clk(clk),
      .rd_rst_n(rx_rst_n),
      .rd_valid(gate_rd_valid),
      .rd_data(gate_rd_data),
      .fifo_wr_bin_q(gate_wr_bin_q),
      .fifo_no_room_q(gate_no_room_q),
      .fifo_rd_bin_q(gate_rd_bin_q),
      .fifo_rd_gray_q(gate_rd_gray_q),
      .\fifo_wr_bin_q.i (gold_wr_bin_q),
      .\fifo_no_room_q.i (gold_no_room_q),
      .\fifo_rd_bin_q.i (gold_rd_bin_q),
      .\fifo_rd_gray_q.i (gold_rd_gray_q),
      .\u_ram.g_macro.g_col[5].u_macro.mem[0] (gate_row[0]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[1] (gate_row[1]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[2] (gate_row[2]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[3] (gate_row[3]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[4] (gate_row[4]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[5] (gate_row[5]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[6] (gate_row[6]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[7] (gate_row[7]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[8] (gate_row[8]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[9] (gate_row[9]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[10] (gate_row[10]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[11] (gate_row[11]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[12] (gate_row[12]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[13] (gate_row[13]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[14] (gate_row[14]),
      .\u_ram.g_macro.g_col[5].u_macro.mem[15] (gate_row[15]),
      .\u_ram.g_macro.g_col[5].u_macro.rdata_out (gate_read_q)
  );

  // Reset in the first step. The start flag column does not merge, because
  // its write data differs in reset, so we assume that it powers up like the
  // original's. Flops without reset that merge share their power-up value.
  always @(*) begin
    if ($initstate) begin
      assume (!phy_rst_n && !rx_rst_n);
      assume (gold_read_q == gate_read_q);
    end
  end

  genvar row;
  generate
    for (row = 0; row < FIFO_DEPTH; row = row + 1) begin : g_row
      always @(*) if ($initstate) assume (gold_row[row] == gate_row[row]);
    end
  endgenerate

  // Every output and every cut register. The write data goes only into the
  // storage, so it is compared at the read data.
  always @(*) begin
    assert (gold_wr_en == gate_wr_en);
    assert (gold_check_beat == gate_check_beat);
    assert (gold_beat == gate_beat);
    assert (gold_erased == gate_erased);
    assert (gold_undecodable == gate_undecodable);
    assert (gold_no_framing == gate_no_framing);
    assert (gold_overflow == gate_overflow);
    assert (gold_conflict == gate_conflict);
    assert (gold_framing_lost == gate_framing_lost);
    assert (gold_framing_source == gate_framing_source);
    assert (gold_framing_up == gate_framing_up);
    assert (gold_full == gate_full);
    assert (gold_rd_valid == gate_rd_valid);
    assert (gold_rd_data == gate_rd_data);
    assert (gold_wr_q == gate_wr_q);
    assert (gold_open_q == gate_open_q);
    assert (gold_stop_q == gate_stop_q);
    assert (gold_good_since_q == gate_good_since_q);
    assert (gold_left_q == gate_left_q);
    assert (gold_wr_bin_q == gate_wr_bin_q);
    assert (gold_no_room_q == gate_no_room_q);
    assert (gold_rd_bin_q == gate_rd_bin_q);
    assert (gold_rd_gray_q == gate_rd_gray_q);
  end

endmodule
