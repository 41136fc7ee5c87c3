// Assertions bound into every acf_lane_rx_reset instance
module acf_lane_rx_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic phy_rx_clk,
    input logic phy_rx_rst_n,
    input logic rx_rst_n,
    input logic phy_rst_n,
    input logic rx_request_n_sync,
    input logic rx_phy_up_sync,
    input logic rx_pending_q
);

  // Edges of phy_rx_clk, to see it stopped from clk
  int unsigned phy_edges = 0;

  always @(posedge phy_rx_clk) phy_edges <= phy_edges + 1;

  // Hits of the cover points, read by the unit testbench
  int unsigned request_while_leaving_hits = 0;
  int unsigned short_request_kept_hits = 0;
  int unsigned phy_clock_stopped_hits = 0;
  int unsigned two_cycle_request_hits = 0;

  // A synchronized request seen since the clk side last left reset
  logic request_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_seen_q <= 1'b0;
    else request_seen_q <= rx_rst_n && (request_seen_q || !rx_request_n_sync);
  end

  // Rule of the whole block
  a_low_in_reset :
  assert property (@(posedge clk or posedge phy_rx_clk) !rst_n |-> !rx_rst_n && !phy_rst_n);

  // Handshake. rx_rst_n changes only at a clk edge and phy_rst_n only at a
  // phy_rx_clk edge, so sampling at the edges of both sees every state.
  // disable iff reads rst_n already released by the edge that samples, so
  // each antecedent also takes the sampled rst_n.
  a_rx_moves_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $changed(
      rx_rst_n
  ) |-> $past(
      rx_phy_up_sync == rx_rst_n
  ));

  a_phy_follows_entry :
  assert property (@(posedge clk or posedge phy_rx_clk) disable iff (!rst_n) rst_n && $fell(
      rx_rst_n
  ) |-> !rx_rst_n until_with !phy_rst_n);

  a_phy_follows_release :
  assert property (@(posedge clk or posedge phy_rx_clk) disable iff (!rst_n) rst_n && $rose(
      rx_rst_n
  ) |-> rx_rst_n until_with phy_rst_n);

  a_phy_moves_to_rx :
  assert property (@(posedge clk or posedge phy_rx_clk) disable iff (!rst_n) rst_n && $changed(
      phy_rst_n
  ) |-> phy_rst_n == rx_rst_n);

  a_release_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $rose(
      rx_rst_n
  ) |-> $past(
      rx_request_n_sync
  ));

  a_entry_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $fell(
      rx_rst_n
  ) |-> $past(
      request_seen_q || !rx_request_n_sync
  ));

  // A request low at two edges while the clk side is up is never lost. The
  // clk side enters reset at the third or fourth edge after the request
  // falls, or after the PHY side rises if it is still leaving reset, so it is
  // seen low at most four edges after the later of the two is sampled.
  a_request_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rx_rst_n && !phy_rx_rst_n ##1 !phy_rx_rst_n |->
      (phy_rst_n || !rx_rst_n) [-> 1] ##[0:4] !rx_rst_n);

  // Cases the tests must reach
  c_request_while_leaving :
  cover property (@(posedge clk) disable iff (!rst_n)
    rx_rst_n && !rx_phy_up_sync && !rx_request_n_sync)
    request_while_leaving_hits++;

  // The request is gone again before the PHY side is out, and only
  // rx_pending_q holds it
  c_short_request_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
    rx_rst_n && !rx_phy_up_sync && rx_request_n_sync && rx_pending_q)
    short_request_kept_hits++;

  c_phy_clock_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) (!rx_rst_n && phy_rst_n && $stable(
      phy_edges
  )) [* 16])
    phy_clock_stopped_hits++;

  c_two_cycle_request :
  cover property (@(posedge clk) disable iff (!rst_n)
    rx_rst_n && phy_rx_rst_n ##1 !phy_rx_rst_n [* 2] ##1 phy_rx_rst_n)
    two_cycle_request_hits++;

endmodule

bind acf_lane_rx_reset acf_lane_rx_reset_chk u_rx_reset_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phy_rx_clk(phy_rx_clk),
    .phy_rx_rst_n(phy_rx_rst_n),
    .rx_rst_n(rx_rst_n),
    .phy_rst_n(phy_rst_n),
    .rx_request_n_sync(rx_request_n_sync),
    .rx_phy_up_sync(rx_phy_up_sync),
    .rx_pending_q(rx_pending_q)
);
