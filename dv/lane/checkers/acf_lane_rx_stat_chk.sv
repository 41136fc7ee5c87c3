// Assertions bound into every acf_lane_rx_stat instance
module acf_lane_rx_stat_chk #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    reg_cfg_req,
    reg_cfg_data,
    rxs_cfg_ack,
    reg_rd_req,
    reg_rd_tag,
    rxs_rd_ack,
    rxs_rd_tag,
    rxs_rd_data,
    rxs_cause_req,
    reg_cause_ack,
    rxs_cfg_valid,
    rxs_sync_tol,
    rxs_loss_markers,
    rxs_erase,
    rxs_restart,
    rxs_clear_q,
    rxs_cause_event,
    rxs_cause_pending_q,
    rxs_cause_ack_sync,
    rxs_prbs_cnt,
    rxs_bad_marker_cnt,
    rxs_loss_cnt
);

  `include "acf_lane_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic reg_cfg_req;
  input logic [CFG_W-1:0] reg_cfg_data;
  input logic rxs_cfg_ack;
  input logic reg_rd_req;
  input logic [RD_TAG_W-1:0] reg_rd_tag;
  input logic rxs_rd_ack;
  input logic [RD_TAG_W-1:0] rxs_rd_tag;
  input logic [RD_DATA_W-1:0] rxs_rd_data;
  input logic [PHY_CAUSES-1:0] rxs_cause_req;
  input logic [PHY_CAUSES-1:0] reg_cause_ack;
  input logic rxs_cfg_valid;
  input logic [TOL_W-1:0] rxs_sync_tol;
  input logic [LOSS_W-1:0] rxs_loss_markers;
  input logic [DATA_LANES-1:0] rxs_erase;
  input logic rxs_restart;
  input logic rxs_clear_q;
  input logic [PHY_CAUSES-1:0] rxs_cause_event;
  input logic [PHY_CAUSES-1:0] rxs_cause_pending_q;
  input logic [PHY_CAUSES-1:0] rxs_cause_ack_sync;
  input logic [PHYS_LANES*LANE_CNT_W-1:0] rxs_prbs_cnt;
  input logic [PHYS_LANES*LANE_CNT_W-1:0] rxs_bad_marker_cnt;
  input logic [PHYS_LANES*LANE_CNT_W-1:0] rxs_loss_cnt;

  // The register side enters reset up to three of our cycles before we do,
  // and its requests, data and acknowledges return to zero meanwhile. Every
  // check that involves them is therefore judged PEER_LAG cycles late and
  // dropped when our own reset came in between.
  localparam integer PEER_LAG = 4;

  logic [PEER_LAG:0] up_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_cycles <= '0;
    else up_cycles <= {up_cycles[PEER_LAG-1:0], 1'b1};
  end

  logic judged;

  assign judged = &up_cycles;

  // Requests from the registers hold their data while outstanding
  a_cfg_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) judged && $past(
      reg_cfg_req != rxs_cfg_ack, PEER_LAG + 1
  ) |-> $past(
      reg_cfg_data, PEER_LAG
  ) == $past(
      reg_cfg_data, PEER_LAG + 1
  ));

  a_rd_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n) judged && $past(
      reg_rd_req != rxs_rd_ack, PEER_LAG + 1
  ) |-> $past(
      reg_rd_tag, PEER_LAG
  ) == $past(
      reg_rd_tag, PEER_LAG + 1
  ));

  // Configuration
  a_cfg_ack_follows :
  assert property (@(posedge clk) disable iff (!rst_n) judged && $past(
      rxs_cfg_ack != $past(rxs_cfg_ack), PEER_LAG
  ) |-> $past(
      rxs_cfg_ack == reg_cfg_req, PEER_LAG
  ));

  a_cfg_only_on_record :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {rxs_erase, rxs_sync_tol, rxs_loss_markers}
  ) || rxs_restart || rxs_clear_q |-> $changed(
      rxs_cfg_ack
  ));

  a_cfg_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rxs_cfg_valid) |-> rxs_cfg_valid);

  a_cfg_valid_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(rxs_cfg_ack) |-> rxs_cfg_valid);

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rxs_restart |=> !rxs_restart);

  // Answers: the tag of the request they answer, held until the next one
  a_answer_tag :
  assert property (@(posedge clk) disable iff (!rst_n) judged && $past(
      rxs_rd_ack != $past(rxs_rd_ack), PEER_LAG
  ) |-> $past(
      rxs_rd_ack == reg_rd_req && rxs_rd_tag == reg_rd_tag, PEER_LAG
  ));

  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$changed(
      rxs_rd_ack
  ) |-> $stable(
      rxs_rd_tag
  ) && $stable(
      rxs_rd_data
  ));

  // Causes: a toggle leaves only when the last one has come back, an event
  // always leaves a pending cause, and a pending cause clears only by a toggle
  a_cause_toggle_acknowledged :
  assert property (@(posedge clk) disable iff (!rst_n) ((rxs_cause_req ^ $past(
      rxs_cause_req
  )) & $past(
      rxs_cause_ack_sync ^ rxs_cause_req
  )) == '0);

  a_cause_ack_returns_request :
  assert property (@(posedge clk) disable iff (!rst_n) judged |-> $past(
      ((reg_cause_ack ^ $past(reg_cause_ack)) & (reg_cause_ack ^ rxs_cause_req)) == '0, PEER_LAG
  ));

  a_cause_event_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rxs_cause_event
  ) & ~rxs_cause_pending_q) == '0);

  a_cause_pending_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rxs_cause_pending_q
  ) & ~rxs_cause_pending_q & ~(rxs_cause_req ^ $past(
      rxs_cause_req
  ))) == '0);

  // Per-lane counters only grow, and stay at their maximum, until a clear
  function automatic bit lanes_grow(logic [PHYS_LANES*LANE_CNT_W-1:0] now,
                                    logic [PHYS_LANES*LANE_CNT_W-1:0] earlier);
    for (int lane = 0; lane < PHYS_LANES; lane++)
    if (now[lane*LANE_CNT_W+:LANE_CNT_W] < earlier[lane*LANE_CNT_W+:LANE_CNT_W]) return 1'b0;
    return 1'b1;
  endfunction

  a_lane_counters_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rxs_clear_q
  ) |-> lanes_grow(
      rxs_prbs_cnt, $past(rxs_prbs_cnt)
  ) && lanes_grow(
      rxs_bad_marker_cnt, $past(rxs_bad_marker_cnt)
  ) && lanes_grow(
      rxs_loss_cnt, $past(rxs_loss_cnt)
  ));

  a_lane_counters_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rxs_clear_q
  ) |-> rxs_prbs_cnt == '0 && rxs_bad_marker_cnt == '0 && rxs_loss_cnt == '0);

  // Cases the tests must reach
  c_cause_merged :
  cover property (@(posedge clk) disable iff (!rst_n) |(rxs_cause_event & rxs_cause_pending_q));

  c_cause_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(rxs_cause_pending_q & (rxs_cause_ack_sync ^ rxs_cause_req)));

  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) rxs_clear_q);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) rxs_restart);

  c_answer :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(rxs_rd_ack));

endmodule

bind acf_lane_rx_stat acf_lane_rx_stat_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_rx_stat_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .rxs_cfg_valid(rxs_cfg_valid),
    .rxs_sync_tol(rxs_sync_tol),
    .rxs_loss_markers(rxs_loss_markers),
    .rxs_erase(rxs_erase),
    .rxs_restart(rxs_restart),
    .rxs_clear_q(rxs_clear_q),
    .rxs_cause_event(rxs_cause_event),
    .rxs_cause_pending_q(rxs_cause_pending_q),
    .rxs_cause_ack_sync(rxs_cause_ack_sync),
    .rxs_prbs_cnt(rxs_prbs_cnt),
    .rxs_bad_marker_cnt(rxs_bad_marker_cnt),
    .rxs_loss_cnt(rxs_loss_cnt)
);
