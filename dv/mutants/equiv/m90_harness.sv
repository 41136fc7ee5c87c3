// Lane registers, statistics and receive reset, original against mutated

// One side at the default build, wired as in acf_lane
module m90_assembly (
    input wire clk,
    input wire rst_n,
    input wire phy_rx_clk,
    input wire phy_rx_rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    input wire tx_pending,
    input wire tx_mode,
    input wire [34:0] aln_locked,
    input wire [209:0] aln_label,
    input wire [139:0] aln_offset,
    input wire [139:0] aln_prbs_errs,
    input wire [34:0] aln_bad_marker,
    input wire [34:0] aln_loss,
    input wire [34:0] dsk_aligned,
    input wire [34:0] dsk_out_of_range,
    input wire [139:0] dsk_delay,
    input wire dsk_t_valid,
    input wire dsk_lane_lost,
    input wire dsk_skew_error,
    input wire rmp_beat,
    input wire [5:0] rmp_erased,
    input wire rmp_undecodable,
    input wire rmp_no_framing,
    input wire rmp_overflow,
    input wire rmp_conflict,
    input wire rmp_framing_lost,
    input wire rmp_framing_source,
    input wire rmp_framing_up,
    output wire rx_rst_n,
    output wire phy_rst_n,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire reg_tx_active,
    output wire [13:0] reg_repair,
    output wire rx_aligned,
    output wire irq,
    output wire rxs_cfg_valid,
    output wire [2:0] rxs_sync_tol,
    output wire [2:0] rxs_loss_markers,
    output wire [31:0] rxs_erase,
    output wire rxs_restart,
    output wire [39:0] cfg_data,
    output wire [40:0] phy_cfg,
    output wire [4209:0] state,
    output wire [13:0] handshake
);

  wire reg_cfg_req;
  wire [39:0] reg_cfg_data;
  wire rxs_cfg_ack;
  wire reg_rd_req;
  wire [10:0] reg_rd_tag;
  wire rxs_rd_ack;
  wire [10:0] rxs_rd_tag;
  wire [47:0] rxs_rd_data;
  wire [4:0] rxs_cause_req;
  wire [4:0] reg_cause_ack;
  wire rxs_aligned;
  wire rxs_framing_up;

  acf_lane_rx_reset u_rx_reset (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_clk(phy_rx_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .rx_rst_n(rx_rst_n),
      .phy_rst_n(phy_rst_n)
  );

  acf_lane_regs u_regs (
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

  acf_lane_rx_stat u_rx_stat (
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

  // Internal state for the invariants: the held record, the configuration
  // in force, every other register, and the handshake and reset chain
  assign cfg_data = u_regs.reg_cfg_data_q;
  assign phy_cfg = {
    u_rx_stat.rxs_cfg_valid_q,
    u_rx_stat.rxs_sync_tol_q,
    u_rx_stat.rxs_loss_markers_q,
    u_rx_stat.rxs_erase_q,
    u_rx_stat.rxs_restart_q,
    u_rx_stat.rxs_clear_q
  };
  assign state = {
    u_regs.apb_setup_q,
    u_regs.apb_wait_q,
    u_regs.apb_ready_q,
    u_regs.apb_error_q,
    u_regs.apb_rdata_q,
    u_regs.apb_count_q,
    u_regs.reg_capture_q,
    u_regs.reg_tx_active_q,
    u_regs.reg_repair_q,
    u_regs.reg_tol_q,
    u_regs.reg_loss_q,
    u_regs.reg_erase_q,
    u_regs.reg_lane_sel_q,
    u_regs.reg_cause_q,
    u_regs.reg_irq_en_q,
    u_regs.reg_cfg_req_q,
    u_regs.reg_cfg_dirty_q,
    u_regs.reg_cfg_restart_q,
    u_regs.reg_cfg_clear_q,
    u_regs.reg_rd_req_q,
    u_regs.reg_rd_tag_q,
    u_regs.reg_rd_busy_q,
    u_regs.reg_cause_seen_q,
    u_regs.u_cfg_ack_sync.sync_meta_q,
    u_regs.u_cfg_ack_sync.sync_out_q,
    u_regs.u_rd_ack_sync.sync_meta_q,
    u_regs.u_rd_ack_sync.sync_out_q,
    u_regs.u_cause_sync.sync_meta_q,
    u_regs.u_cause_sync.sync_out_q,
    u_regs.u_status_sync.sync_meta_q,
    u_regs.u_status_sync.sync_out_q,
    u_rx_reset.rx_rst_n_q,
    u_rx_reset.rx_pending_q,
    u_rx_reset.u_request_sync.sync_meta_q,
    u_rx_reset.u_request_sync.sync_out_q,
    u_rx_reset.u_phy_up_sync.sync_meta_q,
    u_rx_reset.u_phy_up_sync.sync_out_q,
    u_rx_reset.u_phy_reset_sync.sync_meta_q,
    u_rx_reset.u_phy_reset_sync.sync_out_q,
    u_rx_stat.u_cfg_req_sync.sync_meta_q,
    u_rx_stat.u_cfg_req_sync.sync_out_q,
    u_rx_stat.rxs_cfg_ack_q,
    u_rx_stat.rxs_prbs_errs_q,
    u_rx_stat.rxs_bad_marker_q,
    u_rx_stat.rxs_loss_q,
    u_rx_stat.rxs_beat_q,
    u_rx_stat.rxs_erased_q,
    u_rx_stat.rxs_undecodable_q,
    u_rx_stat.rxs_no_framing_q,
    u_rx_stat.rxs_overflow_q,
    u_rx_stat.rxs_prbs_cnt,
    u_rx_stat.rxs_bad_marker_cnt,
    u_rx_stat.rxs_loss_cnt,
    u_rx_stat.rxs_rx_cnt_q,
    u_rx_stat.u_rd_req_sync.sync_meta_q,
    u_rx_stat.u_rd_req_sync.sync_out_q,
    u_rx_stat.rxs_rd_seen_q,
    u_rx_stat.rxs_rd_pick_q,
    u_rx_stat.rxs_pick_state_q,
    u_rx_stat.rxs_pick_prbs_q,
    u_rx_stat.rxs_pick_bad_marker_q,
    u_rx_stat.rxs_pick_loss_q,
    u_rx_stat.rxs_rd_ack_q,
    u_rx_stat.rxs_rd_tag_q,
    u_rx_stat.rxs_rd_data_q,
    u_rx_stat.u_cause_ack_sync.sync_meta_q,
    u_rx_stat.u_cause_ack_sync.sync_out_q,
    u_rx_stat.rxs_cause_pending_q,
    u_rx_stat.rxs_cause_req_q,
    u_rx_stat.rxs_aligned_q,
    u_rx_stat.rxs_framing_up_q
  };
  assign handshake = {
    u_rx_reset.rx_rst_n_q,
    u_rx_reset.u_phy_reset_sync.sync_meta_q,
    u_rx_reset.u_phy_reset_sync.sync_out_q,
    u_rx_reset.u_phy_up_sync.sync_meta_q,
    u_rx_reset.u_phy_up_sync.sync_out_q,
    u_regs.reg_cfg_dirty_q,
    u_regs.reg_cfg_restart_q,
    u_regs.reg_cfg_clear_q,
    u_regs.reg_cfg_req_q,
    u_regs.u_cfg_ack_sync.sync_meta_q,
    u_regs.u_cfg_ack_sync.sync_out_q,
    u_rx_stat.u_cfg_req_sync.sync_meta_q,
    u_rx_stat.u_cfg_req_sync.sync_out_q,
    u_rx_stat.rxs_cfg_ack_q
  };

endmodule

// Both sides on shared inputs
module m90_harness (
    input wire clk,
    input wire rst_n,
    input wire phy_rx_clk,
    input wire phy_rx_rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    input wire tx_pending,
    input wire tx_mode,
    input wire [34:0] aln_locked,
    input wire [209:0] aln_label,
    input wire [139:0] aln_offset,
    input wire [139:0] aln_prbs_errs,
    input wire [34:0] aln_bad_marker,
    input wire [34:0] aln_loss,
    input wire [34:0] dsk_aligned,
    input wire [34:0] dsk_out_of_range,
    input wire [139:0] dsk_delay,
    input wire dsk_t_valid,
    input wire dsk_lane_lost,
    input wire dsk_skew_error,
    input wire rmp_beat,
    input wire [5:0] rmp_erased,
    input wire rmp_undecodable,
    input wire rmp_no_framing,
    input wire rmp_overflow,
    input wire rmp_conflict,
    input wire rmp_framing_lost,
    input wire rmp_framing_source,
    input wire rmp_framing_up
);

  // Outputs of each side, in port order
  wire gold_rx_rst_n;
  wire gold_phy_rst_n;
  wire [31:0] gold_prdata;
  wire gold_pready;
  wire gold_pslverr;
  wire gold_reg_tx_active;
  wire [13:0] gold_reg_repair;
  wire gold_rx_aligned;
  wire gold_irq;
  wire gold_rxs_cfg_valid;
  wire [2:0] gold_rxs_sync_tol;
  wire [2:0] gold_rxs_loss_markers;
  wire [31:0] gold_rxs_erase;
  wire gold_rxs_restart;
  wire [39:0] gold_cfg_data;
  wire [40:0] gold_phy_cfg;
  wire [4209:0] gold_state;
  wire [13:0] gold_handshake;

  wire gate_rx_rst_n;
  wire gate_phy_rst_n;
  wire [31:0] gate_prdata;
  wire gate_pready;
  wire gate_pslverr;
  wire gate_reg_tx_active;
  wire [13:0] gate_reg_repair;
  wire gate_rx_aligned;
  wire gate_irq;
  wire gate_rxs_cfg_valid;
  wire [2:0] gate_rxs_sync_tol;
  wire [2:0] gate_rxs_loss_markers;
  wire [31:0] gate_rxs_erase;
  wire gate_rxs_restart;
  wire [39:0] gate_cfg_data;
  wire [40:0] gate_phy_cfg;
  wire [4209:0] gate_state;
  wire [13:0] gate_handshake;

  gold_m90_assembly u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_clk(phy_rx_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .tx_pending(tx_pending),
      .tx_mode(tx_mode),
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
      .rmp_framing_up(rmp_framing_up),
      .rx_rst_n(gold_rx_rst_n),
      .phy_rst_n(gold_phy_rst_n),
      .prdata(gold_prdata),
      .pready(gold_pready),
      .pslverr(gold_pslverr),
      .reg_tx_active(gold_reg_tx_active),
      .reg_repair(gold_reg_repair),
      .rx_aligned(gold_rx_aligned),
      .irq(gold_irq),
      .rxs_cfg_valid(gold_rxs_cfg_valid),
      .rxs_sync_tol(gold_rxs_sync_tol),
      .rxs_loss_markers(gold_rxs_loss_markers),
      .rxs_erase(gold_rxs_erase),
      .rxs_restart(gold_rxs_restart),
      .cfg_data(gold_cfg_data),
      .phy_cfg(gold_phy_cfg),
      .state(gold_state),
      .handshake(gold_handshake)
  );

  gate_m90_assembly u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_clk(phy_rx_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .tx_pending(tx_pending),
      .tx_mode(tx_mode),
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
      .rmp_framing_up(rmp_framing_up),
      .rx_rst_n(gate_rx_rst_n),
      .phy_rst_n(gate_phy_rst_n),
      .prdata(gate_prdata),
      .pready(gate_pready),
      .pslverr(gate_pslverr),
      .reg_tx_active(gate_reg_tx_active),
      .reg_repair(gate_reg_repair),
      .rx_aligned(gate_rx_aligned),
      .irq(gate_irq),
      .rxs_cfg_valid(gate_rxs_cfg_valid),
      .rxs_sync_tol(gate_rxs_sync_tol),
      .rxs_loss_markers(gate_rxs_loss_markers),
      .rxs_erase(gate_rxs_erase),
      .rxs_restart(gate_rxs_restart),
      .cfg_data(gate_cfg_data),
      .phy_cfg(gate_phy_cfg),
      .state(gate_state),
      .handshake(gate_handshake)
  );

  // Reset in the first step. Every other input, both clocks included, is free
  // in every step, so edges of the two clocks come in any order or together.
  // The synchronizers are plain flops here, with no metastability.
  reg first_step = 1'b1;

  always @($global_clock) first_step <= 1'b0;

  always @* begin
    if (first_step) assume (!rst_n);
  end

  // Reset chain: rx_rst_n, the PHY side's synchronizer and its copy back in clk
  wire rx_rst_n_q = gold_handshake[13];
  wire phy_rst_next_n = gold_handshake[12];
  wire phy_rst_n = gold_handshake[11];
  wire phy_up_meta = gold_handshake[10];
  wire phy_up = gold_handshake[9];

  // Configuration handshake
  wire cfg_dirty = gold_handshake[8];
  wire cfg_restart = gold_handshake[7];
  wire cfg_clear = gold_handshake[6];
  wire cfg_req = gold_handshake[5];
  wire cfg_ack_meta = gold_handshake[4];
  wire cfg_ack_sync = gold_handshake[3];
  wire phy_req_meta = gold_handshake[2];
  wire phy_req_sync = gold_handshake[1];
  wire phy_ack = gold_handshake[0];

  // PHY side about to enter reset
  wire phy_leaving = phy_rst_n && !phy_rst_next_n;

  // Record loaded since the clk side left reset
  reg cfg_loaded;

  always @(posedge clk or negedge gold_rx_rst_n) begin
    if (!gold_rx_rst_n) cfg_loaded <= 1'b0;
    else cfg_loaded <= 1'b1;
  end

  // Outputs read in clk and by the users of the two resets
  wire outputs_same = gate_rx_rst_n == gold_rx_rst_n && gate_phy_rst_n == gold_phy_rst_n &&
      gate_prdata == gold_prdata && gate_pready == gold_pready && gate_pslverr == gold_pslverr &&
      gate_reg_tx_active == gold_reg_tx_active && gate_reg_repair == gold_reg_repair &&
      gate_rx_aligned == gold_rx_aligned && gate_irq == gold_irq;

  // Configuration in force. A record whose request toggled just before
  // rx_rst_n fell can still be taken in the last cycle before phy_rst_n
  // falls, with the reset value of the held data. Its readers take it only
  // at the next phy_rx_clk edge, which resets them, so that cycle is left
  // out. The two readers without a reset (rmp_erase_s2 and aln_diff_q) are
  // written again in reset, before anything that uses them leaves it.
  wire config_same = phy_leaving || (gate_rxs_cfg_valid == gold_rxs_cfg_valid &&
      gate_rxs_sync_tol == gold_rxs_sync_tol && gate_rxs_loss_markers == gold_rxs_loss_markers &&
      gate_rxs_erase == gold_rxs_erase && gate_rxs_restart == gold_rxs_restart);

  // State of the two sides
  wire state_same = gate_state == gold_state && (!cfg_loaded || gate_cfg_data == gold_cfg_data) &&
      (phy_leaving || gate_phy_cfg == gold_phy_cfg);

  // A move of rx_rst_n passes down the chain before the next one starts
  wire [2:0] chain_steps = (rx_rst_n_q != phy_rst_next_n) + (phy_rst_next_n != phy_rst_n) +
      (phy_rst_n != phy_up_meta) + (phy_up_meta != phy_up);
  wire chain_ok = chain_steps <= 3'd1;

  // Until the first clk edge after rx_rst_n rises, both handshake halves
  // are as reset, so the PHY side cannot take the reset value then
  wire sender_ok = cfg_loaded ||
      (cfg_dirty && !cfg_restart && !cfg_clear && !cfg_req && !cfg_ack_meta && !cfg_ack_sync);
  wire receiver_ok = cfg_loaded || !rx_rst_n_q || !phy_rst_n ||
      (!phy_req_meta && !phy_req_sync && !phy_ack);

  always @* begin
    assert (outputs_same);
    assert (config_same);
    assert (state_same);
    assert (chain_ok);
    assert (sender_ok);
    assert (receiver_ok);
  end

endmodule
