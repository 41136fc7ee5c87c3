// Lane deskew, repair and remapping at the PHY interface. The transmit half
// and the registers run in clk; the receive half runs in phy_rx_clk up to the
// clock-crossing FIFO, whose read side delivers in clk. The top level only
// connects the units.
module acf_lane #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    tx_in_valid,
    tx_in_ready,
    tx_in_soc,
    tx_in_data,
    phy_tx_data,
    phy_rx_clk,
    phy_rx_rst_n,
    phy_rx_data,
    phy_rx_err,
    rx_out_valid,
    rx_out_soc,
    rx_out_data,
    rx_out_erase,
    rx_aligned,
    irq,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;

  // Transmit input
  input wire tx_in_valid;
  output wire tx_in_ready;
  input wire tx_in_soc;
  input wire [BEAT_W-1:0] tx_in_data;

  // PHY transmit
  output wire [PHY_W-1:0] phy_tx_data;

  // PHY receive
  input wire phy_rx_clk;
  input wire phy_rx_rst_n;
  input wire [PHY_W-1:0] phy_rx_data;
  input wire [PHYS_LANES-1:0] phy_rx_err;

  // Receive output
  output wire rx_out_valid;
  output wire rx_out_soc;
  output wire [BEAT_W-1:0] rx_out_data;
  output wire [DATA_LANES-1:0] rx_out_erase;
  output wire rx_aligned;
  output wire irq;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // Reset domains of the receive half, each asserted and released in its
  // own clock
  wire rx_rst_n;
  wire phy_rst_n;

  acf_lane_rx_reset u_rx_reset (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_clk(phy_rx_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .rx_rst_n(rx_rst_n),
      .phy_rst_n(phy_rst_n)
  );

  // Registers to transmit
  wire reg_tx_active;
  wire [REPAIR_W-1:0] reg_repair;
  wire tx_pending;
  wire tx_mode;

  // Registers to and from the receive half
  wire reg_cfg_req;
  wire [CFG_W-1:0] reg_cfg_data;
  wire rxs_cfg_ack;
  wire reg_rd_req;
  wire [RD_TAG_W-1:0] reg_rd_tag;
  wire rxs_rd_ack;
  wire [RD_TAG_W-1:0] rxs_rd_tag;
  wire [RD_DATA_W-1:0] rxs_rd_data;
  wire [PHY_CAUSES-1:0] rxs_cause_req;
  wire [PHY_CAUSES-1:0] reg_cause_ack;
  wire rxs_aligned;
  wire rxs_framing_up;

  // Receive configuration in force
  wire rxs_cfg_valid;
  wire [TOL_W-1:0] rxs_sync_tol;
  wire [LOSS_W-1:0] rxs_loss_markers;
  wire [DATA_LANES-1:0] rxs_erase;
  wire rxs_restart;

  // Per-lane alignment
  wire [PHYS_LANES-1:0] aln_locked;
  wire [PHYS_LANES*LABEL_W-1:0] aln_label;
  wire [PHYS_LANES*OFFSET_W-1:0] aln_offset;
  wire [PHYS_LANES-1:0] aln_marker;
  wire [PHYS_LANES-1:0] aln_good_marker;
  wire [PHYS_LANES-1:0] aln_bad_marker;
  wire [PHYS_LANES-1:0] aln_loss;
  wire [PHY_W-1:0] aln_word;
  wire [PHYS_LANES-1:0] aln_err;
  wire [PHYS_LANES*PRBS_ERR_W-1:0] aln_prbs_errs;

  // Deskew
  wire dsk_restart;
  wire [PHYS_LANES*DELAY_W-1:0] dsk_delay;
  wire [PHYS_LANES-1:0] dsk_aligned;
  wire [PHYS_LANES-1:0] dsk_out_of_range;
  wire dsk_t_valid;
  wire dsk_marker_first;
  wire dsk_marker_beat;
  wire dsk_skew_error;
  wire dsk_lane_lost;

  // Remap
  wire rmp_wr_en;
  wire [FIFO_W-1:0] rmp_wr_data;
  wire rmp_check_beat;
  wire rmp_beat;
  wire [ERASED_W-1:0] rmp_erased;
  wire rmp_undecodable;
  wire rmp_no_framing;
  wire rmp_overflow;
  wire rmp_conflict;
  wire rmp_framing_lost;
  wire rmp_framing_source;
  wire rmp_framing_up;

  // FIFO
  wire fifo_full;
  wire fifo_rd_valid;
  wire [FIFO_W-1:0] fifo_rd_data;

  acf_lane_tx #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(tx_in_valid),
      .tx_in_ready(tx_in_ready),
      .tx_in_soc(tx_in_soc),
      .tx_in_data(tx_in_data),
      .reg_tx_active(reg_tx_active),
      .reg_repair(reg_repair),
      .tx_pending(tx_pending),
      .tx_mode(tx_mode),
      .phy_tx_data(phy_tx_data)
  );

  acf_lane_regs #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rx_rst_n(rx_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .reg_tx_active(reg_tx_active),
      .reg_repair(reg_repair),
      .tx_pending(tx_pending),
      .tx_mode(tx_mode),
      .reg_cfg_req(reg_cfg_req),
      .reg_cfg_data(reg_cfg_data),
      .rxs_cfg_ack(rxs_cfg_ack),
      .reg_rd_req(reg_rd_req),
      .reg_rd_tag(reg_rd_tag),
      .rxs_rd_ack(rxs_rd_ack),
      .rxs_rd_tag(rxs_rd_tag),
      .rxs_rd_data(rxs_rd_data),
      .rxs_cause_req(rxs_cause_req),
      .reg_cause_ack(reg_cause_ack),
      .rxs_aligned(rxs_aligned),
      .rxs_framing_up(rxs_framing_up),
      .rx_aligned(rx_aligned),
      .irq(irq)
  );

  acf_lane_rx_stat #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_rx_stat (
      .clk(phy_rx_clk),
      .rst_n(phy_rst_n),
      .reg_cfg_req(reg_cfg_req),
      .reg_cfg_data(reg_cfg_data),
      .rxs_cfg_ack(rxs_cfg_ack),
      .reg_rd_req(reg_rd_req),
      .reg_rd_tag(reg_rd_tag),
      .rxs_rd_ack(rxs_rd_ack),
      .rxs_rd_tag(rxs_rd_tag),
      .rxs_rd_data(rxs_rd_data),
      .rxs_cause_req(rxs_cause_req),
      .reg_cause_ack(reg_cause_ack),
      .rxs_aligned(rxs_aligned),
      .rxs_framing_up(rxs_framing_up),
      .rxs_cfg_valid(rxs_cfg_valid),
      .rxs_sync_tol(rxs_sync_tol),
      .rxs_loss_markers(rxs_loss_markers),
      .rxs_erase(rxs_erase),
      .rxs_restart(rxs_restart),
      .aln_locked(aln_locked),
      .aln_label(aln_label),
      .aln_offset(aln_offset),
      .aln_prbs_errs(aln_prbs_errs),
      .aln_bad_marker(aln_bad_marker),
      .aln_loss(aln_loss),
      .dsk_aligned(dsk_aligned),
      .dsk_out_of_range(dsk_out_of_range),
      .dsk_delay(dsk_delay),
      .dsk_t_valid(dsk_t_valid),
      .dsk_lane_lost(dsk_lane_lost),
      .dsk_skew_error(dsk_skew_error),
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

  genvar lane;
  generate
    for (lane = 0; lane < PHYS_LANES; lane = lane + 1) begin : g_lane
      acf_lane_align #(
          .DATA_LANES (DATA_LANES),
          .SPARE_LANES(SPARE_LANES),
          .AM_PERIOD  (AM_PERIOD),
          .SKEW_WORDS (SKEW_WORDS),
          .FIFO_DEPTH (FIFO_DEPTH)
      ) u_align (
          .clk(phy_rx_clk),
          .rst_n(phy_rst_n),
          .phy_word(phy_rx_data[lane*LANE_W+:LANE_W]),
          .phy_err(phy_rx_err[lane]),
          .restart(dsk_restart),
          .sync_tol(rxs_sync_tol),
          .loss_markers(rxs_loss_markers),
          .aligned(dsk_aligned[lane]),
          .delay(dsk_delay[lane*DELAY_W+:DELAY_W]),
          .marker_first(dsk_marker_first),
          .marker_beat(dsk_marker_beat),
          .check_beat(rmp_check_beat),
          .locked(aln_locked[lane]),
          .label(aln_label[lane*LABEL_W+:LABEL_W]),
          .offset(aln_offset[lane*OFFSET_W+:OFFSET_W]),
          .marker(aln_marker[lane]),
          .good_marker(aln_good_marker[lane]),
          .bad_marker(aln_bad_marker[lane]),
          .loss(aln_loss[lane]),
          .out_word(aln_word[lane*LANE_W+:LANE_W]),
          .out_err(aln_err[lane]),
          .prbs_errs(aln_prbs_errs[lane*PRBS_ERR_W+:PRBS_ERR_W])
      );
    end
  endgenerate

  acf_lane_deskew #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_deskew (
      .clk(phy_rx_clk),
      .rst_n(phy_rst_n),
      .aln_locked(aln_locked),
      .aln_label(aln_label),
      .aln_marker(aln_marker),
      .rxs_restart(rxs_restart),
      .rxs_cfg_valid(rxs_cfg_valid),
      .dsk_restart(dsk_restart),
      .dsk_delay(dsk_delay),
      .dsk_aligned(dsk_aligned),
      .dsk_out_of_range(dsk_out_of_range),
      .dsk_t_valid(dsk_t_valid),
      .dsk_marker_first(dsk_marker_first),
      .dsk_marker_beat(dsk_marker_beat),
      .dsk_skew_error(dsk_skew_error),
      .dsk_lane_lost(dsk_lane_lost)
  );

  acf_lane_remap #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_remap (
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
      .fifo_full(fifo_full),
      .rmp_wr_en(rmp_wr_en),
      .rmp_wr_data(rmp_wr_data),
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

  acf_lane_cdc_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wr_clk(phy_rx_clk),
      .wr_rst_n(phy_rst_n),
      .wr_en(rmp_wr_en),
      .wr_data(rmp_wr_data),
      .wr_full(fifo_full),
      .rd_clk(clk),
      .rd_rst_n(rx_rst_n),
      .rd_valid(fifo_rd_valid),
      .rd_data(fifo_rd_data)
  );

  assign rx_out_valid = fifo_rd_valid;
  assign rx_out_soc   = fifo_rd_data[FIFO_SOC];
  assign rx_out_erase = fifo_rd_data[FIFO_ERASE_LO+:DATA_LANES];
  assign rx_out_data  = fifo_rd_data[FIFO_DATA_LO+:BEAT_W];

endmodule
