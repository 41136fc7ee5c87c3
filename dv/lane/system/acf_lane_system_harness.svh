// Codec A's encoder, lane blocks A and B and codec B's decoder with their
// APB buses, shared by the system testbenches

  // Buses: 0 codec A, 1 lane A, 2 lane B, 3 codec B
  logic clk_a;
  logic clk_b;
  logic phy_clk_b;
  logic rst_n;
  logic phy_rst_n_b;
  logic psel[4];
  logic penable[4];
  logic pwrite[4];
  logic [11:0] paddr[4];
  logic [31:0] pwdata[4];
  logic [3:0] pstrb[4];
  logic [31:0] prdata[4];
  logic pready[4];
  logic pslverr[4];

  // Encoder
  logic enc_in_valid;
  logic enc_in_soc;
  logic [BEAT_W-1:0] enc_in_data;
  logic enc_out_valid;
  logic enc_out_soc;
  logic [BEAT_W-1:0] enc_out_data;
  logic enc_out_cut;

  // Lane transmit input
  logic lane_tx_valid;
  logic lane_tx_ready;
  logic lane_tx_soc;
  logic [BEAT_W-1:0] lane_tx_data;
  logic [PHY_W-1:0] phy_tx_a;
  logic [PHY_W-1:0] phy_tx_b;
  logic [PHY_W-1:0] phy_rx_b;

  // Lane receive output to the decoder
  logic lane_rx_valid;
  logic lane_rx_soc;
  logic [BEAT_W-1:0] lane_rx_data;
  logic [DATA_LANES-1:0] lane_rx_erase;
  logic lane_rx_aligned;

  // Decoder
  logic dec_out_valid;
  logic dec_out_soc;
  logic [BEAT_W-1:0] dec_out_data;
  logic dec_out_poison;
  logic sts_valid;
  logic sts_uncorr;
  logic sts_cut;
  logic [4:0] sts_symbols;
  logic [8:0] sts_bits;
  logic [4:0] sts_erasures;

  //--------------------------------------------------------------------
  // Instances
  //--------------------------------------------------------------------
  acf_top codec_a (
      .clk(clk_a),
      .rst_n(rst_n),
      .rx_in_valid(1'b0),
      .rx_in_soc(1'b0),
      .rx_in_data('0),
      .rx_in_erase('0),
      .rx_out_valid(),
      .rx_out_soc(),
      .rx_out_data(),
      .rx_out_poison(),
      .rx_sts_valid(),
      .rx_sts_uncorr(),
      .rx_sts_detect(),
      .rx_sts_cut(),
      .rx_sts_symbols(),
      .rx_sts_bits(),
      .rx_sts_erasures(),
      .tx_in_valid(enc_in_valid),
      .tx_in_soc(enc_in_soc),
      .tx_in_data(enc_in_data),
      .tx_out_valid(enc_out_valid),
      .tx_out_soc(enc_out_soc),
      .tx_out_data(enc_out_data),
      .tx_out_cut(enc_out_cut),
      .psel(psel[0]),
      .penable(penable[0]),
      .pwrite(pwrite[0]),
      .paddr(paddr[0]),
      .pwdata(pwdata[0]),
      .pstrb(pstrb[0]),
      .pprot(3'b000),
      .prdata(prdata[0]),
      .pready(pready[0]),
      .pslverr(pslverr[0])
  );

  acf_lane #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) lane_a (
      .clk(clk_a),
      .rst_n(rst_n),
      .tx_in_valid(lane_tx_valid),
      .tx_in_ready(lane_tx_ready),
      .tx_in_soc(lane_tx_soc),
      .tx_in_data(lane_tx_data),
      .phy_tx_data(phy_tx_a),
      .phy_rx_clk(clk_b),
      .phy_rx_rst_n(rst_n),
      .phy_rx_data(phy_tx_b),
      .phy_rx_err('0),
      .rx_out_valid(),
      .rx_out_soc(),
      .rx_out_data(),
      .rx_out_erase(),
      .rx_aligned(),
      .irq(),
      .psel(psel[1]),
      .penable(penable[1]),
      .pwrite(pwrite[1]),
      .paddr(paddr[1]),
      .pwdata(pwdata[1]),
      .pstrb(pstrb[1]),
      .pprot(3'b000),
      .prdata(prdata[1]),
      .pready(pready[1]),
      .pslverr(pslverr[1])
  );

  acf_lane #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) lane_b (
      .clk(clk_b),
      .rst_n(rst_n),
      .tx_in_valid(1'b0),
      .tx_in_ready(),
      .tx_in_soc(1'b0),
      .tx_in_data('0),
      .phy_tx_data(phy_tx_b),
      .phy_rx_clk(phy_clk_b),
      .phy_rx_rst_n(phy_rst_n_b),
      .phy_rx_data(phy_rx_b),
      .phy_rx_err('0),
      .rx_out_valid(lane_rx_valid),
      .rx_out_soc(lane_rx_soc),
      .rx_out_data(lane_rx_data),
      .rx_out_erase(lane_rx_erase),
      .rx_aligned(lane_rx_aligned),
      .irq(),
      .psel(psel[2]),
      .penable(penable[2]),
      .pwrite(pwrite[2]),
      .paddr(paddr[2]),
      .pwdata(pwdata[2]),
      .pstrb(pstrb[2]),
      .pprot(3'b000),
      .prdata(prdata[2]),
      .pready(pready[2]),
      .pslverr(pslverr[2])
  );

  acf_top codec_b (
      .clk(clk_b),
      .rst_n(rst_n),
      .rx_in_valid(lane_rx_valid),
      .rx_in_soc(lane_rx_soc),
      .rx_in_data(lane_rx_data),
      .rx_in_erase(lane_rx_erase),
      .rx_out_valid(dec_out_valid),
      .rx_out_soc(dec_out_soc),
      .rx_out_data(dec_out_data),
      .rx_out_poison(dec_out_poison),
      .rx_sts_valid(sts_valid),
      .rx_sts_uncorr(sts_uncorr),
      .rx_sts_detect(),
      .rx_sts_cut(sts_cut),
      .rx_sts_symbols(sts_symbols),
      .rx_sts_bits(sts_bits),
      .rx_sts_erasures(sts_erasures),
      .tx_in_valid(1'b0),
      .tx_in_soc(1'b0),
      .tx_in_data('0),
      .tx_out_valid(),
      .tx_out_soc(),
      .tx_out_data(),
      .tx_out_cut(),
      .psel(psel[3]),
      .penable(penable[3]),
      .pwrite(pwrite[3]),
      .paddr(paddr[3]),
      .pwdata(pwdata[3]),
      .pstrb(pstrb[3]),
      .pprot(3'b000),
      .prdata(prdata[3]),
      .pready(pready[3]),
      .pslverr(pslverr[3])
  );

  //--------------------------------------------------------------------
  // Checks and random numbers
  //--------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  bit [31:0] rng_state = 32'h1;

  function automatic void check(bit ok, string message);
    if (ok) passed++;
    else begin
      failed++;
      $display("ERROR [%0t] %s", $time, message);
    end
  endfunction

  function automatic bit [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction


  //--------------------------------------------------------------------
  // APB
  //--------------------------------------------------------------------
  task automatic apb(input int bus, input bit write, input bit [11:0] addr, input bit [31:0] data,
                     output bit [31:0] rdata, output bit error);
    int waits;
    if (bus < 2) @(negedge clk_a);
    else @(negedge clk_b);
    psel[bus] = 1;
    penable[bus] = 0;
    pwrite[bus] = write;
    paddr[bus] = addr;
    pwdata[bus] = data;
    pstrb[bus] = write ? 4'hF : 4'h0;
    if (bus < 2) @(negedge clk_a);
    else @(negedge clk_b);
    penable[bus] = 1;
    waits = 0;
    forever begin
      if (bus < 2) @(posedge clk_a);
      else @(posedge clk_b);
      if (pready[bus] === 1'b1 || waits > 200) break;
      waits++;
    end
    check(pready[bus] === 1'b1, $sformatf("APB access to 0x%03h on bus %0d never ended", addr, bus
          ));
    rdata = prdata[bus];
    error = (pslverr[bus] === 1'b1);
    if (bus < 2) @(negedge clk_a);
    else @(negedge clk_b);
    psel[bus] = 0;
    penable[bus] = 0;
  endtask

  task automatic write_reg(input int bus, input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    apb(bus, 1, addr, data, rdata, error);
    check(!error, $sformatf("write of 0x%03h on bus %0d ended with pslverr", addr, bus));
  endtask

  task automatic read_reg(input int bus, input bit [11:0] addr, output bit [31:0] data);
    bit error;
    apb(bus, 0, addr, '0, data, error);
    check(!error, $sformatf("read of 0x%03h on bus %0d ended with pslverr", addr, bus));
  endtask

  task automatic wait_tx_settled(input int bus);
    bit [31:0] status;
    int tries;
    tries = 0;
    do begin
      read_reg(bus, LANE_STATUS, status);
      tries++;
    end while (status[3] && tries < 4 * AM_PERIOD);
    check(!status[3], $sformatf("transmit change on bus %0d never took effect", bus));
  endtask
