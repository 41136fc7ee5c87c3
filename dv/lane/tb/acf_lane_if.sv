// Ports of one acf_lane end, with its clocks

interface acf_lane_if;
  import acf_lane_model_pkg::*;

  // Clocks. The clock process of the top reads these in every half cycle.
  logic clk;
  logic phy_rx_clk;
  real clk_period = 2.778;
  real rx_clk_delay = 0.0;

  logic rst_n;
  logic tx_in_valid;
  logic tx_in_ready;
  logic tx_in_soc;
  logic [BEAT_W-1:0] tx_in_data;
  logic [PHY_W-1:0] phy_tx_data;
  logic phy_rx_rst_n;
  logic [PHY_W-1:0] phy_rx_data;
  logic [PHYS_LANES-1:0] phy_rx_err;
  logic rx_out_valid;
  logic rx_out_soc;
  logic [BEAT_W-1:0] rx_out_data;
  logic [DATA_LANES-1:0] rx_out_erase;
  logic rx_aligned;
  logic irq;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  bit checks_on = 0;
  bit [7:0] name = "?";

  // The receive output holds no transfer in reset
  property out_quiet_in_reset;
    @(posedge clk) disable iff (!checks_on) !rst_n |-> !rx_out_valid && !tx_in_ready && !pready;
  endproperty
  out_quiet_in_reset_a :
  assert property (out_quiet_in_reset)
  else acf_lane_log::error($sformatf("%s: a port took a transfer in reset", name));

  // Control outputs are known out of reset
  property known_outputs;
    @(posedge clk) disable iff (!checks_on || !rst_n) !$isunknown(
        {tx_in_ready, rx_out_valid, rx_aligned, irq, pready}
    );
  endproperty
  known_outputs_a :
  assert property (known_outputs)
  else acf_lane_log::error($sformatf("%s: control output unknown", name));

  // Valid receive beats carry known data
  property known_beats;
    @(posedge clk) disable iff (!checks_on || !rst_n) rx_out_valid |-> !$isunknown(
        {rx_out_soc, rx_out_erase}
    );
  endproperty
  known_beats_a :
  assert property (known_beats)
  else acf_lane_log::error($sformatf("%s: receive beat with unknown soc or erasures", name));
endinterface
