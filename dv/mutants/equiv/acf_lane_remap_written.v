// Lane remap as the receive FIFO sees it
module acf_lane_remap_written (
    clk,
    rst_n,
    aln_word,
    aln_err,
    aln_label,
    aln_good_marker,
    dsk_aligned,
    dsk_marker_beat,
    dsk_restart,
    rxs_erase,
    fifo_full,
    rmp_wr_en,
    rmp_wr_data,
    rmp_check_beat,
    rmp_beat,
    rmp_erased,
    rmp_undecodable,
    rmp_no_framing,
    rmp_overflow,
    rmp_conflict,
    rmp_framing_lost,
    rmp_framing_source,
    rmp_framing_up
);

  // Default build
  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 2048;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PHY_W-1:0] aln_word;
  input wire [PHYS_LANES-1:0] aln_err;
  input wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  input wire [PHYS_LANES-1:0] aln_good_marker;
  input wire [PHYS_LANES-1:0] dsk_aligned;
  input wire dsk_marker_beat;
  input wire dsk_restart;
  input wire [DATA_LANES-1:0] rxs_erase;
  input wire fifo_full;
  output wire rmp_wr_en;
  output wire [FIFO_W-1:0] rmp_wr_data;
  output wire rmp_check_beat;
  output wire rmp_beat;
  output wire [ERASED_W-1:0] rmp_erased;
  output wire rmp_undecodable;
  output wire rmp_no_framing;
  output wire rmp_overflow;
  output wire rmp_conflict;
  output wire rmp_framing_lost;
  output wire rmp_framing_source;
  output wire rmp_framing_up;

  wire [FIFO_W-1:0] remap_wr_data;

  acf_lane_remap #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_remap (
      .clk(clk),
      .rst_n(rst_n),
      .aln_word(aln_word),
      .aln_err(aln_err),
      .aln_label(aln_label),
      .aln_good_marker(aln_good_marker),
      .dsk_aligned(dsk_aligned),
      .dsk_marker_beat(dsk_marker_beat),
      .dsk_restart(dsk_restart),
      .rxs_erase(rxs_erase),
      .fifo_full(fifo_full),
      .rmp_wr_en(rmp_wr_en),
      .rmp_wr_data(remap_wr_data),
      .rmp_check_beat(rmp_check_beat),
      .rmp_beat(rmp_beat),
      .rmp_erased(rmp_erased),
      .rmp_undecodable(rmp_undecodable),
      .rmp_no_framing(rmp_no_framing),
      .rmp_overflow(rmp_overflow),
      .rmp_conflict(rmp_conflict),
      .rmp_framing_lost(rmp_framing_lost),
      .rmp_framing_source(rmp_framing_source),
      .rmp_framing_up(rmp_framing_up)
  );

  // The FIFO's storage takes the write data only with rmp_wr_en, so the
  // data counts only then.
  assign rmp_wr_data = rmp_wr_en ? remap_wr_data : {FIFO_W{1'b0}};

endmodule
