// Reset controller of the receive half. The clk side of the receive half
// enters reset first, three or four clk cycles after phy_rx_rst_n falls, and
// the PHY side follows rx_rst_n through a synchronizer, so each side's reset
// asserts and releases at an edge of its own clock and nothing outside it
// sees a flop clear between edges. rx_rst_n moves only once the PHY side has
// followed its last move, so the two sides always pass through reset
// together, however short the request.
module acf_lane_rx_reset (
    clk,
    rst_n,
    phy_rx_clk,
    phy_rx_rst_n,
    rx_rst_n,
    phy_rst_n
);

  input wire clk;
  input wire rst_n;
  input wire phy_rx_clk;
  input wire phy_rx_rst_n;
  // Receive half's reset in clk, and in phy_rx_clk
  output wire rx_rst_n;
  output wire phy_rst_n;

  reg rx_rst_n_q;
  reg rx_pending_q;
  wire rx_request_n_sync;
  wire rx_phy_up_sync;

  // Request and the PHY side's state, in clk
  acf_sync_bit #(
      .WIDTH(1)
  ) u_request_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(phy_rx_rst_n),
      .q(rx_request_n_sync)
  );

  acf_sync_bit #(
      .WIDTH(1)
  ) u_phy_up_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(phy_rst_n),
      .q(rx_phy_up_sync)
  );

  // clk side. A request that arrives while the PHY side is still leaving
  // reset waits for it; the PHY side's synchronizer would otherwise miss a
  // short release, and the two sides' handshake state would differ.
  wire rx_settled = rx_rst_n_q == rx_phy_up_sync;
  wire rx_enter = !rx_request_n_sync || rx_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_rst_n_q   <= 1'b0;
      rx_pending_q <= 1'b0;
    end else begin
      if (rx_settled) rx_rst_n_q <= rx_rst_n_q ? !rx_enter : rx_request_n_sync;
      rx_pending_q <= rx_rst_n_q && !rx_settled && rx_enter;
    end
  end

  assign rx_rst_n = rx_rst_n_q;

  // PHY side follows. rst_n clears it at once, and its release finds
  // rx_rst_n still low, so only rx_rst_n releases it.
  acf_sync_bit #(
      .WIDTH(1)
  ) u_phy_reset_sync (
      .clk(phy_rx_clk),
      .rst_n(rst_n),
      .d(rx_rst_n_q),
      .q(phy_rst_n)
  );

endmodule
