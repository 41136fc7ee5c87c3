// Link layer reset from an unknown state: two ends back to back, control
// outputs known during and after every reset

`timescale 1ns / 1ps

module tb_link_reset_x;

  localparam real CLOCK_PERIOD = 2.778;
  localparam real DRIVE_DELAY = CLOCK_PERIOD / 4;
  localparam real STREAM_DELAY = CLOCK_PERIOD / 8;

  // Default size
  localparam integer LINE_W = 320;
  localparam integer OUT_W = 2 * LINE_W;
  localparam integer FLIT_BEATS = 8;
  localparam integer HDR_W = 64;
  localparam integer CRC_W = 64;

  // Line and link start. The hold-off covers the line delay with room to
  // spare, and is written in the first cycle after each reset.
  localparam integer LINE_DELAY = 12;
  localparam integer HOLDOFF = 64;
  localparam integer UP_CYCLES = 2000;
  localparam integer DRAIN_CYCLES = 20000;
  localparam integer RETRAIN_CYCLES = 2000;
  localparam integer MAX_CYCLES = 100000;

  // Registers
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_INIT_HOLDOFF = 12'h01C;
  localparam [11:0] REG_UNMAPPED = 12'h020;
  localparam [11:0] REG_TX_PAYLOAD = 12'h040;
  localparam [11:0] REG_TX_REPLAYS = 12'h050;
  localparam [11:0] REG_RX_DELIVERED = 12'h058;
  localparam [11:0] REG_RX_BAD = 12'h060;
  localparam [31:0] LINK_ID = 32'hACF1_0100;

  // Checked outputs, the same on both ends
  localparam integer CONTROLS = 9;
  localparam integer RETRAIN = 1;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "link_up",
      "retrain_req",
      "line_tx_valid",
      "line_tx_sof",
      "rx_out_valid",
      "rx_out_sof",
      "tx_in_ready",
      "pready",
      "pslverr"
  };
  localparam string END_NAMES[2] = '{"A", "B"};
  localparam integer MAX_PRINTS = 20;

  logic clk;
  logic rst_n[2];
  logic tx_in_valid[2];
  wire tx_in_ready[2];
  logic [LINE_W-1:0] tx_in_data[2];
  wire line_tx_valid[2];
  logic line_tx_ready[2];
  wire line_tx_sof[2];
  wire [LINE_W-1:0] line_tx_data[2];
  logic line_rx_valid[2];
  logic line_rx_sof[2];
  logic [LINE_W-1:0] line_rx_data[2];
  logic line_rx_poison[2];
  wire rx_out_valid[2];
  wire rx_out_sof[2];
  wire [OUT_W-1:0] rx_out_data[2];
  wire link_up[2];
  wire retrain_req[2];
  logic psel[2];
  logic penable[2];
  logic pwrite[2];
  logic [11:0] paddr[2];
  logic [31:0] pwdata[2];
  logic [3:0] pstrb[2];
  logic [2:0] pprot[2];
  wire [31:0] prdata[2];
  wire pready[2];
  wire pslverr[2];

  for (genvar e = 0; e < 2; e++) begin : g_end
    acf_link dut (
        .clk(clk),
        .rst_n(rst_n[e]),
        .tx_in_valid(tx_in_valid[e]),
        .tx_in_ready(tx_in_ready[e]),
        .tx_in_data(tx_in_data[e]),
        .line_tx_valid(line_tx_valid[e]),
        .line_tx_ready(line_tx_ready[e]),
        .line_tx_sof(line_tx_sof[e]),
        .line_tx_data(line_tx_data[e]),
        .line_rx_valid(line_rx_valid[e]),
        .line_rx_sof(line_rx_sof[e]),
        .line_rx_data(line_rx_data[e]),
        .line_rx_poison(line_rx_poison[e]),
        .rx_out_valid(rx_out_valid[e]),
        .rx_out_sof(rx_out_sof[e]),
        .rx_out_data(rx_out_data[e]),
        .link_up(link_up[e]),
        .retrain_req(retrain_req[e]),
        .psel(psel[e]),
        .penable(penable[e]),
        .pwrite(pwrite[e]),
        .paddr(paddr[e]),
        .pwdata(pwdata[e]),
        .pstrb(pstrb[e]),
        .pprot(pprot[e]),
        .prdata(prdata[e]),
        .pready(pready[e]),
        .pslverr(pslverr[e])
    );
  end

  function automatic logic [CONTROLS-1:0] controls(int e);
    return {
      pslverr[e],
      pready[e],
      tx_in_ready[e],
      rx_out_sof[e],
      rx_out_valid[e],
      line_tx_sof[e],
      line_tx_valid[e],
      retrain_req[e],
      link_up[e]
    };
  endfunction

  // Clock
  initial begin
    clk = 0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Checks
  // Outputs settle after the rising edge and are sampled at the falling edge.
  // Inputs change an eighth or a quarter period after the rising edge, so
  // every sample sees the inputs of its own cycle.
  string phase = "start";
  bit checking = 0;
  bit in_reset[2] = '{0, 0};
  int after_release[2] = '{0, 0};
  int checks = 0;
  int failed_checks = 0;
  int failures = 0;
  int reset_checks = 0;
  int idle_checks = 0;
  int traffic_checks = 0;
  bit [CONTROLS-1:0] seen_high[2] = '{'0, '0};
  bit retrain_allowed = 1;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog, for a design that never takes or delivers what the phases wait for
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("link_reset_x: watchdog after %0d cycles in phase %s", cycle, phase);
      $display("link_reset_x: %0d passed, %0d failed", checks - failed_checks, failed_checks + 1);
      $error("link_reset_x: watchdog");
      $finish;
    end
  end

  function automatic void fail(string msg);
    failures++;
    if (failures <= MAX_PRINTS) $display("cycle %0d, %s: %s", cycle, phase, msg);
  endfunction

  // One check outside the output samples
  function automatic void expect_true(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
      failed_checks++;
    end
  endfunction

  // Control outputs are known in every check. Every output of an end is low
  // in its reset and in the first cycle after it, which is the cycle of the
  // release, up to the first rising edge that sees reset high. Data outputs
  // are known whenever their valid is high.
  function automatic bit check_end(int e, string where);
    bit bad = 0;
    bit expect_low = in_reset[e] || after_release[e] <= 1;
    logic [CONTROLS-1:0] now = controls(e);
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(now[i])) begin
        fail($sformatf("%s %s is %b %s", END_NAMES[e], CONTROL_NAMES[i], now[i], where));
        bad = 1;
      end else if (expect_low && now[i] !== 1'b0) begin
        fail($sformatf("%s %s is high %s", END_NAMES[e], CONTROL_NAMES[i], where));
        bad = 1;
      end else if (i == RETRAIN && !retrain_allowed && now[i] === 1'b1) begin
        fail($sformatf(
             "%s retrain_req is high %s, with both ends reset together", END_NAMES[e], where));
        bad = 1;
      end
      if (now[i] === 1'b1) seen_high[e][i] = 1;
    end
    if (expect_low && (line_tx_data[e] !== '0 || rx_out_data[e] !== '0 || prdata[e] !== '0)) begin
      fail($sformatf("%s data output not low %s", END_NAMES[e], where));
      bad = 1;
    end
    if (line_tx_valid[e] === 1'b1 && $isunknown(line_tx_data[e])) begin
      fail($sformatf("%s line_tx_data unknown with valid %s", END_NAMES[e], where));
      bad = 1;
    end
    if (rx_out_valid[e] === 1'b1 && $isunknown(rx_out_data[e])) begin
      fail($sformatf("%s rx_out_data unknown with valid %s", END_NAMES[e], where));
      bad = 1;
    end
    return bad;
  endfunction

  function automatic void check_outputs(string where);
    bit bad = 0;
    for (int e = 0; e < 2; e++) begin
      string at;
      at = in_reset[e] ? {where, ", in reset"} :
          $sformatf("%s, cycle %0d after reset", where, after_release[e]);
      if (check_end(e, at)) bad = 1;
    end
    checks++;
    if (bad) failed_checks++;
    if (in_reset[0] || in_reset[1]) reset_checks++;
    else if (phase == "idle" || phase == "link start") idle_checks++;
    else traffic_checks++;
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      for (int e = 0; e < 2; e++) if (!in_reset[e]) after_release[e]++;
      check_outputs("at the falling edge");
    end
  end

  // Line: each direction delays the beats it takes by LINE_DELAY cycles,
  // poisons a few and has no backpressure toward the receiver. Beats taken
  // are recorded at the falling edge.
  typedef struct {
    int due;
    logic sof;
    logic [LINE_W-1:0] data;
  } line_beat_t;

  line_beat_t line_queue[2][$];
  int ready_percent = 100;
  int poison_per_mille = 0;

  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (line_tx_valid[e] === 1'b1 && line_tx_ready[e] === 1'b1)
        line_queue[e].push_back('{cycle + LINE_DELAY, line_tx_sof[e], line_tx_data[e]});
    end
  end

  // Protocol beats taken, for the flit counts
  int beats_taken[2] = '{0, 0};
  int flits_delivered[2] = '{0, 0};
  bit tx_hold[2] = '{0, 0};

  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!in_reset[e] && tx_in_valid[e] === 1'b1 && tx_in_ready[e] === 1'b1) begin
        beats_taken[e]++;
        tx_hold[e] = 0;
      end
      if (!in_reset[e] && rx_out_valid[e] === 1'b1 && rx_out_sof[e] === 1'b1) flits_delivered[e]++;
    end
  end

  // Inputs
  function automatic logic [LINE_W-1:0] random_beat();
    logic [LINE_W-1:0] beat;
    for (int i = 0; i < LINE_W; i += 32) beat[i+:32] = $urandom;
    return beat;
  endfunction

  task automatic drive_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // The receiving end sees the far end's beats, poisoned now and then. SOF
  // and poison are free while valid is low.
  function automatic void drive_line(int e);
    int from = 1 - e;
    line_rx_valid[e]  = 0;
    line_rx_sof[e]    = 1'bx;
    line_rx_poison[e] = 1'bx;
    line_rx_data[e]   = random_beat();
    if (line_queue[from].size() > 0 && line_queue[from][0].due <= cycle) begin
      line_beat_t beat = line_queue[from].pop_front();
      line_rx_valid[e]  = 1;
      line_rx_sof[e]    = beat.sof;
      line_rx_data[e]   = beat.data;
      line_rx_poison[e] = ($urandom % 1000) < poison_per_mille;
    end
  endfunction

  // A beat stays offered until taken. The header and CRC fields, which the
  // block ignores, are X, and so is the data while valid is low. Once
  // offering ends, the flit under way is still completed.
  bit offering[2] = '{0, 0};

  function automatic void drive_protocol(int e);
    if (tx_hold[e]) return;
    if ((offering[e] || beats_taken[e] % FLIT_BEATS != 0) && ($urandom % 100) < 70) begin
      logic [LINE_W-1:0] beat = random_beat();
      int position = beats_taken[e] % FLIT_BEATS;
      if (position == 0) beat[HDR_W-1:0] = 'x;
      if (position == FLIT_BEATS - 1) beat[LINE_W-1-:CRC_W] = 'x;
      tx_in_valid[e] = 1;
      tx_in_data[e]  = beat;
      tx_hold[e]     = 1;
    end else begin
      tx_in_valid[e] = 0;
      tx_in_data[e]  = 'x;
    end
  endfunction

  // The APB request fields are free while psel is low, pprot always
  function automatic void apb_idle(int e);
    psel[e] = 0;
    penable[e] = 0;
    pwrite[e] = 1'bx;
    paddr[e] = 'x;
    pwdata[e] = 'x;
    pstrb[e] = 'x;
    pprot[e] = 'x;
  endfunction

  function automatic void end_unknown(int e);
    tx_in_valid[e] = 1'bx;
    tx_in_data[e] = 'x;
    line_tx_ready[e] = 1'bx;
    psel[e] = 1'bx;
    penable[e] = 1'bx;
    pwrite[e] = 1'bx;
    paddr[e] = 'x;
    pwdata[e] = 'x;
    pstrb[e] = 'x;
    pprot[e] = 'x;
  endfunction

  function automatic void end_idle(int e);
    tx_in_valid[e] = 0;
    tx_in_data[e] = 'x;
    tx_hold[e] = 0;
    line_tx_ready[e] = 1;
    apb_idle(e);
  endfunction

  // Line and protocol beats are driven in every cycle, ahead of the tasks,
  // which change reset and APB a quarter period after the edge. An end in
  // reset keeps the inputs that the reset task gave it.
  bit driving[2] = '{0, 0};

  always @(posedge clk) begin
    #(STREAM_DELAY);
    for (int e = 0; e < 2; e++) begin
      drive_line(e);
      if (in_reset[e]) continue;
      if (driving[e]) begin
        drive_protocol(e);
        line_tx_ready[e] = ($urandom % 100) < ready_percent;
      end else begin
        line_tx_ready[e] = 1;
      end
    end
  end

  // APB4 access with its setup phase
  task automatic apb_access(int e, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int waits;
    psel[e] = 1;
    penable[e] = 0;
    pwrite[e] = write;
    paddr[e] = addr;
    pwdata[e] = write ? wdata : 'x;
    pstrb[e] = write ? 4'hF : 4'h0;
    pprot[e] = 3'b010;
    drive_edge();
    penable[e] = 1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (pready[e] !== 1'b1 && waits < 8);
    rdata = prdata[e];
    error = pslverr[e];
    expect_true(pready[e] === 1'b1, $sformatf(
                "%s APB access to 0x%03h got no pready", END_NAMES[e], addr));
    if (!write)
      expect_true(!$isunknown(rdata), $sformatf(
                  "%s APB read of 0x%03h returned %h", END_NAMES[e], addr, rdata));
    drive_edge();
    apb_idle(e);
  endtask

  task automatic apb_write(int e, logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    apb_access(e, 1, addr, wdata, rdata, error);
  endtask

  // A few reads and writes, the unmapped read returning pslverr
  task automatic apb_traffic(int e, int rounds);
    logic [31:0] rdata;
    logic error;
    for (int i = 0; i < rounds; i++) begin
      apb_access(e, 0, REG_ID, 'x, rdata, error);
      expect_true(rdata === LINK_ID && error === 1'b0, $sformatf(
                  "%s ID read %h, pslverr %b", END_NAMES[e], rdata, error));
      apb_access(e, 0, REG_UNMAPPED, 'x, rdata, error);
      expect_true(error === 1'b1, $sformatf("%s unmapped read without pslverr", END_NAMES[e]));
      apb_access(e, 1, REG_CTRL, 32'h1, rdata, error);
      apb_access(e, 0, REG_STATUS, 'x, rdata, error);
      apb_access(e, 0, REG_TX_PAYLOAD, 'x, rdata, error);
      apb_access(e, 0, REG_RX_DELIVERED, 'x, rdata, error);
      repeat ($urandom_range(0, 30)) drive_edge();
    end
  endtask

  // Reset of one or both ends, asserted between clock edges and released a
  // quarter period after a rising edge, as the integrator's synchronizer
  // would. Inputs of an end in reset are X, except the line from the other
  // end, which keeps running.
  task automatic reset_ends(bit [1:0] ends, int cycles);
    for (int e = 0; e < 2; e++) begin
      if (!ends[e]) continue;
      in_reset[e] = 1;
      driving[e] = 0;
      offering[e] = 0;
      rst_n[e] = 0;
      apb_idle(e);
    end
    checking = 1;
    #(CLOCK_PERIOD / 10);
    check_outputs("just after reset was asserted");
    for (int e = 0; e < 2; e++) if (ends[e]) end_unknown(e);
    repeat (cycles) drive_edge();
    for (int e = 0; e < 2; e++) if (ends[e]) end_idle(e);
    drive_edge();
    for (int e = 0; e < 2; e++) begin
      if (!ends[e]) continue;
      rst_n[e] = 1;
      in_reset[e] = 0;
      after_release[e] = 0;
      beats_taken[e] = 0;
      flits_delivered[e] = 0;
    end

    // An access in the first cycle after reset, which sets the hold-off
    fork
      if (ends[0]) apb_write(0, REG_INIT_HOLDOFF, HOLDOFF);
      if (ends[1]) apb_write(1, REG_INIT_HOLDOFF, HOLDOFF);
    join
  endtask

  task automatic wait_link_up();
    int waited = 0;
    phase = "link start";
    while (!(link_up[0] === 1'b1 && link_up[1] === 1'b1) && waited < UP_CYCLES) begin
      drive_edge();
      waited++;
    end
    expect_true(link_up[0] === 1'b1 && link_up[1] === 1'b1, $sformatf(
                "link not up %0d cycles after reset", UP_CYCLES));
  endtask

  task automatic idle_phase(int cycles);
    phase = "idle";
    repeat (cycles) drive_edge();
  endtask

  // Protocol beats and APB accesses at both ends, with a stalling and
  // poisoned line
  task automatic start_traffic();
    phase = "traffic";
    ready_percent = 90;
    poison_per_mille = 3;
    for (int e = 0; e < 2; e++) begin
      driving[e]  = 1;
      offering[e] = 1;
    end
  endtask

  // Offers stop at a flit boundary and the line turns clean, so that every
  // flit taken reaches the far end
  task automatic stop_traffic();
    int waited = 0;
    offering = '{0, 0};
    while ((beats_taken[0] % FLIT_BEATS != 0 || beats_taken[1] % FLIT_BEATS != 0 || tx_hold[0] ||
            tx_hold[1]) && waited < DRAIN_CYCLES) begin
      drive_edge();
      waited++;
    end
    waited = 0;
    ready_percent = 100;
    poison_per_mille = 0;
    while (!(flits_delivered[0] == beats_taken[1] / FLIT_BEATS &&
             flits_delivered[1] == beats_taken[0] / FLIT_BEATS) && waited < DRAIN_CYCLES) begin
      drive_edge();
      waited++;
    end
    for (int e = 0; e < 2; e++)
      expect_true(flits_delivered[1-e] == beats_taken[e] / FLIT_BEATS, $sformatf(
                  "%s took %0d flits and %s delivered %0d",
                  END_NAMES[e],
                  beats_taken[e] / FLIT_BEATS,
                  END_NAMES[1-e],
                  flits_delivered[1-e]
                  ));
    $display("link_reset_x: %0d and %0d flits delivered", flits_delivered[1], flits_delivered[0]);
  endtask

  task automatic traffic_phase(int rounds, int cycles);
    logic [31:0] replays[2];
    logic [31:0] bad[2];
    logic error;
    start_traffic();
    fork
      apb_traffic(0, rounds);
      apb_traffic(1, rounds);
      repeat (cycles) drive_edge();
    join
    stop_traffic();
    for (int e = 0; e < 2; e++) begin
      apb_access(e, 0, REG_TX_REPLAYS, 'x, replays[e], error);
      apb_access(e, 0, REG_RX_BAD, 'x, bad[e], error);
    end
    $display("link_reset_x: bad flits received %0d and %0d, flits replayed %0d and %0d", bad[0],
             bad[1], replays[0], replays[1]);
  endtask

  // Every control output of both ends went high in the phase, or retrain_req
  // alone where the phase is meant to raise it
  function automatic void expect_seen(string what, bit [CONTROLS-1:0] wanted);
    for (int e = 0; e < 2; e++) begin
      for (int i = 0; i < CONTROLS; i++) begin
        if (wanted[i])
          expect_true(seen_high[e][i], $sformatf(
                      "%s %s never went high %s", END_NAMES[e], CONTROL_NAMES[i], what));
      end
      seen_high[e] = '0;
    end
  endfunction

  localparam bit [CONTROLS-1:0] WANT_TRAFFIC = ~(CONTROLS'(1) << RETRAIN);
  localparam bit [CONTROLS-1:0] WANT_RETRAIN = CONTROLS'(1) << RETRAIN;

  initial begin
    int unsigned seed;
    int rounds;
    int traffic_cycles;
    int reset_cycles;
    int waited;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    if (!$value$plusargs("TRAFFIC_CYCLES=%d", traffic_cycles)) traffic_cycles = 2000;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    void'($urandom(seed));
    $display("link_reset_x: seed %0d, traffic %0d cycles with %0d APB rounds, reset %0d cycles",
             seed, traffic_cycles, rounds, reset_cycles);

    // Unknown state, clock running, reset and inputs unknown
    for (int e = 0; e < 2; e++) begin
      rst_n[e] = 1'bx;
      end_unknown(e);
      in_reset[e] = 1;
    end
    repeat (3) drive_edge();
    for (int e = 0; e < 2; e++) rst_n[e] = 1;
    repeat (3) drive_edge();
    #(CLOCK_PERIOD / 5);

    // Both ends from X
    reset_ends(2'b11, reset_cycles);
    wait_link_up();
    idle_phase(200);
    traffic_phase(rounds, traffic_cycles);
    expect_seen("after the first reset", WANT_TRAFFIC);

    // End B alone in mid-traffic, which both ends must answer with retrain
    start_traffic();
    repeat (300) drive_edge();
    reset_ends(2'b10, reset_cycles);
    driving[1] = 1;
    offering[1] = 1;
    phase = "traffic";
    waited = 0;
    while (!(retrain_req[0] === 1'b1 && retrain_req[1] === 1'b1) && waited < RETRAIN_CYCLES) begin
      drive_edge();
      waited++;
    end
    drive_edge();
    expect_seen("after the reset of B alone", WANT_RETRAIN);

    // Both ends in mid-traffic, after which neither raises retrain
    repeat (100) drive_edge();
    reset_ends(2'b11, reset_cycles);
    retrain_allowed = 0;
    wait_link_up();
    idle_phase(100);
    traffic_phase(rounds / 2, traffic_cycles / 2);
    @(negedge clk);
    checking = 0;
    expect_seen("after the reset of both in traffic", WANT_TRAFFIC);

    $display("link_reset_x: %0d checks in reset, %0d idle, %0d with traffic", reset_checks,
             idle_checks, traffic_checks);
    $display("link_reset_x: %0d passed, %0d failed", checks - failed_checks, failed_checks);
    if (failures > 0) $error("link_reset_x: %0d failures", failures);
    $finish;
  end

endmodule
