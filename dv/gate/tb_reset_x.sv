// Reset from an unknown state: control outputs known during and after reset

`timescale 1ns / 1ps

module tb_reset_x;

  localparam real CLOCK_PERIOD = 2.778;
  localparam real DRIVE_DELAY = CLOCK_PERIOD / 4;

  // Default build and code RS(544,514)
  localparam integer SYM_W = 10;
  localparam integer LANES = 32;
  localparam integer DATA_W = SYM_W * LANES;
  localparam integer N = 544;
  localparam integer T = 15;
  localparam integer BEATS = N / LANES;
  localparam integer LATENCY = 95;
  localparam integer ENC_LATENCY = BEATS + 3;
  localparam [31:0] CODE_DEFAULT = {1'b0, 3'd0, 4'd15, 4'd0, 4'd15, 6'd0, 10'd544};
  localparam [31:0] CODE_ILLEGAL = {1'b0, 3'd0, 4'd15, 4'd0, 4'd0, 6'd0, 10'd544};

  // Registers
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_FEATURES = 12'h004;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_RX_CODE = 12'h010;
  localparam [11:0] REG_TX_CODE = 12'h018;
  localparam [11:0] REG_WORDS = 12'h040;
  localparam [11:0] REG_UNCORR_WORDS = 12'h050;
  localparam [11:0] REG_UNMAPPED = 12'h020;

  // Checked outputs
  localparam integer CONTROLS = 9;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "rx_out_valid",
      "rx_out_soc",
      "rx_out_poison",
      "rx_sts_valid",
      "pready",
      "pslverr",
      "tx_out_valid",
      "tx_out_soc",
      "tx_out_cut"
  };
  localparam integer MAX_PRINTS = 20;

  logic clk;
  logic rst_n;
  logic rx_in_valid;
  logic rx_in_soc;
  logic [DATA_W-1:0] rx_in_data;
  logic [LANES-1:0] rx_in_erase;
  wire rx_out_valid;
  wire rx_out_soc;
  wire [DATA_W-1:0] rx_out_data;
  wire rx_out_poison;
  wire rx_sts_valid;
  wire rx_sts_uncorr;
  wire rx_sts_detect;
  wire rx_sts_cut;
  wire [4:0] rx_sts_symbols;
  wire [8:0] rx_sts_bits;
  wire [4:0] rx_sts_erasures;
  logic tx_in_valid;
  logic tx_in_soc;
  logic [DATA_W-1:0] tx_in_data;
  wire tx_out_valid;
  wire tx_out_soc;
  wire [DATA_W-1:0] tx_out_data;
  wire tx_out_cut;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  acf_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(rx_in_data),
      .rx_in_erase(rx_in_erase),
      .rx_out_valid(rx_out_valid),
      .rx_out_soc(rx_out_soc),
      .rx_out_data(rx_out_data),
      .rx_out_poison(rx_out_poison),
      .rx_sts_valid(rx_sts_valid),
      .rx_sts_uncorr(rx_sts_uncorr),
      .rx_sts_detect(rx_sts_detect),
      .rx_sts_cut(rx_sts_cut),
      .rx_sts_symbols(rx_sts_symbols),
      .rx_sts_bits(rx_sts_bits),
      .rx_sts_erasures(rx_sts_erasures),
      .tx_in_valid(tx_in_valid),
      .tx_in_soc(tx_in_soc),
      .tx_in_data(tx_in_data),
      .tx_out_valid(tx_out_valid),
      .tx_out_soc(tx_out_soc),
      .tx_out_data(tx_out_data),
      .tx_out_cut(tx_out_cut),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  wire [CONTROLS-1:0] controls = {
    tx_out_cut,
    tx_out_soc,
    tx_out_valid,
    pslverr,
    pready,
    rx_sts_valid,
    rx_out_poison,
    rx_out_soc,
    rx_out_valid
  };

  // Data and status outputs, checked only where every output must be low
  wire [2*DATA_W+32+3+5+9+5-1:0] others = {
    rx_out_data,
    rx_sts_uncorr,
    rx_sts_detect,
    rx_sts_cut,
    rx_sts_symbols,
    rx_sts_bits,
    rx_sts_erasures,
    tx_out_data,
    prdata
  };

  // Clock
  initial begin
    clk = 0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Checks
  // Outputs settle after the rising edge and are sampled at the falling edge.
  // Inputs change a quarter period after the rising edge, so every sample
  // sees the inputs of its own cycle.
  string phase = "start";
  bit checking = 0;
  bit in_reset = 0;
  int after_release = 0;
  int checks = 0;
  int failed_checks = 0;
  int failures = 0;
  int reset_checks = 0;
  int idle_checks = 0;
  int traffic_checks = 0;
  bit [CONTROLS-1:0] seen_high = '0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    failures++;
    if (failures <= MAX_PRINTS) $display("cycle %0d, %s: %s", cycle, phase, msg);
  endfunction

  // Control outputs are known in every check. Every output is low in reset,
  // up to the first rising edge after it and in the cycle behind that edge.
  function automatic void check_outputs(string where);
    bit bad = 0;
    bit expect_low = in_reset || after_release <= 2;
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[i])) begin
        fail($sformatf("%s is %b %s", CONTROL_NAMES[i], controls[i], where));
        bad = 1;
      end else if (expect_low && controls[i] !== 1'b0) begin
        fail($sformatf("%s is high %s", CONTROL_NAMES[i], where));
        bad = 1;
      end
      if (controls[i] === 1'b1) seen_high[i] = 1;
    end
    if (expect_low && others !== '0) begin
      fail($sformatf("data or status output not low %s", where));
      bad = 1;
    end
    checks++;
    if (bad) failed_checks++;
  endfunction

  always @(negedge clk) begin
    string where;
    if (checking) begin
      if (!in_reset) after_release++;
      where = in_reset ? "during reset" : $sformatf("in cycle %0d after reset", after_release);
      check_outputs(where);
      if (in_reset) reset_checks++;
      else if (phase == "idle") idle_checks++;
      else traffic_checks++;
    end
  end

  // Inputs
  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W; i += 32) d[i+:32] = $urandom;
    return d;
  endfunction

  task automatic drive_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // The specification ignores SOC without valid and pprot always, and APB
  // leaves the request fields free while psel is low. Those get X.
  function automatic void rx_idle();
    rx_in_valid = 0;
    rx_in_soc   = 1'bx;
    rx_in_data  = random_data();
    rx_in_erase = $urandom;
  endfunction

  function automatic void tx_idle();
    tx_in_valid = 0;
    tx_in_soc   = 1'bx;
    tx_in_data  = random_data();
  endfunction

  function automatic void apb_idle();
    psel = 0;
    penable = 0;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  endfunction

  function automatic void all_idle();
    rx_idle();
    tx_idle();
    apb_idle();
  endfunction

  function automatic void all_unknown();
    rx_in_valid = 1'bx;
    rx_in_soc = 1'bx;
    rx_in_data = 'x;
    rx_in_erase = 'x;
    tx_in_valid = 1'bx;
    tx_in_soc = 1'bx;
    tx_in_data = 'x;
    psel = 1'bx;
    penable = 1'bx;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  endfunction

  // Receive words on the default code. A zero word with e errors and f
  // erasures (2e + f <= 2t) is corrected, random data is uncorrectable, and
  // a word of fewer beats is cut by the next SOC.
  typedef enum {
    WORD_CLEAN,
    WORD_ERRORS,
    WORD_ERASURES,
    WORD_RANDOM,
    WORD_CUT
  } word_kind_t;

  task automatic rx_word(word_kind_t kind, int gap_percent);
    logic [DATA_W-1:0] beats[BEATS];
    logic [LANES-1:0] erase[BEATS];
    int errors;
    int erasures;
    int count;
    errors = 0;
    erasures = 0;
    count = BEATS;
    for (int b = 0; b < BEATS; b++) begin
      beats[b] = (kind == WORD_RANDOM) ? random_data() : '0;
      erase[b] = '0;
    end
    case (kind)
      WORD_ERRORS: errors = $urandom_range(1, T);
      WORD_ERASURES: begin
        erasures = $urandom_range(1, 2 * T);
        errors   = $urandom_range(0, (2 * T - erasures) / 2);
      end
      WORD_CUT: count = $urandom_range(1, BEATS - 1);
      default: ;
    endcase
    for (int i = 0; i < erasures; i++) begin
      int position = $urandom_range(0, N - 1);
      erase[position/LANES][position%LANES] = 1;
    end
    for (int i = 0; i < errors; i++) begin
      int position = $urandom_range(0, N - 1);
      beats[position/LANES][(position%LANES)*SYM_W+:SYM_W] = $urandom_range(1, (1 << SYM_W) - 1);
    end
    for (int b = 0; b < count; b++) begin
      while ($urandom % 100 < gap_percent) begin
        rx_idle();
        drive_edge();
      end
      rx_in_valid = 1;
      rx_in_soc   = (b == 0);
      rx_in_data  = beats[b];
      rx_in_erase = erase[b];
      drive_edge();
    end
    rx_idle();
  endtask

  task automatic rx_traffic(int words);
    for (int i = 0; i < words; i++) begin
      word_kind_t kind = word_kind_t'(i % 5);
      if (kind == WORD_CUT && i == words - 1) kind = WORD_CLEAN;
      rx_word(kind, (i % 3 == 0) ? 10 : 0);
    end
  endtask

  // Transmit words with random message symbols, every fourth one cut
  task automatic tx_traffic(int words);
    for (int i = 0; i < words; i++) begin
      int count = (i % 4 == 3 && i < words - 1) ? $urandom_range(1, BEATS - 1) : BEATS;
      for (int b = 0; b < count; b++) begin
        if ($urandom % 100 < 5) begin
          tx_idle();
          drive_edge();
        end
        tx_in_valid = 1;
        tx_in_soc   = (b == 0);
        tx_in_data  = random_data();
        drive_edge();
      end
      tx_idle();
    end
  endtask

  // APB4 access with its setup phase
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata);
    int waits;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 'x;
    pstrb = write ? 4'hF : 4'h0;
    pprot = 3'b010;
    drive_edge();
    penable = 1;
    waits   = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (pready !== 1'b1 && waits < 8);
    if (pready !== 1'b1) begin
      fail($sformatf("APB access to 0x%03h got no pready", addr));
      failed_checks++;
    end
    drive_edge();
    apb_idle();
  endtask

  task automatic apb_traffic(int rounds);
    for (int i = 0; i < rounds; i++) begin
      apb_access(0, REG_ID, 'x);
      apb_access(0, REG_UNMAPPED, 'x);
      apb_access(1, REG_RX_CODE, CODE_DEFAULT);
      apb_access(1, REG_TX_CODE, CODE_DEFAULT);
      apb_access(1, REG_RX_CODE, CODE_ILLEGAL);
      apb_access(0, REG_STATUS, 'x);
      apb_access(0, REG_WORDS, 'x);
      apb_access(0, REG_UNCORR_WORDS, 'x);
      apb_access(0, REG_FEATURES, 'x);
      repeat ($urandom_range(0, 20)) drive_edge();
    end
  endtask

  task automatic traffic(int words);
    fork
      rx_traffic(words);
      tx_traffic(words);
      apb_traffic(words / 2 + 1);
    join
  endtask

  // Reset is asserted between clock edges and released a quarter period
  // after a rising edge, as the integrator's synchronizer would.
  task automatic reset_phase(int cycles);
    in_reset = 1;
    phase = "reset";
    rst_n = 0;
    checking = 1;
    #(CLOCK_PERIOD / 10);
    check_outputs("just after reset was asserted");
    reset_checks++;
    all_unknown();
    repeat (cycles) drive_edge();
    all_idle();
    drive_edge();
    rst_n = 1;
    in_reset = 0;
    after_release = 0;
  endtask

  task automatic idle_phase(int cycles);
    phase = "idle";
    repeat (cycles) begin
      all_idle();
      drive_edge();
    end
  endtask

  task automatic traffic_phase(int words);
    phase = "traffic";
    traffic(words);
    repeat (LATENCY + BEATS + 20) begin
      all_idle();
      drive_edge();
    end
  endtask

  // Reset lands while receive and transmit words are in flight
  task automatic reset_under_traffic(int words, int reset_cycles);
    phase = "traffic";
    fork
      traffic(words);
    join_none
    repeat (LATENCY + 2 * BEATS) drive_edge();
    disable fork;
    reset_phase(reset_cycles);
  endtask

  initial begin
    int unsigned seed;
    int idle_cycles;
    int words;
    int reset_cycles;
    bit [CONTROLS-1:0] high_after_reset;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 300;
    if (!$value$plusargs("WORDS=%d", words)) words = 20;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    void'($urandom(seed));
    $display("reset_x: seed %0d, %0d idle cycles, %0d words, reset %0d cycles", seed, idle_cycles,
             words, reset_cycles);

    // Unknown state, clock running, reset and inputs unknown
    rst_n = 1'bx;
    all_unknown();
    repeat (3) drive_edge();
    rst_n = 1;
    repeat (3) drive_edge();

    #(CLOCK_PERIOD / 5);
    reset_phase(reset_cycles);
    idle_phase(idle_cycles);
    seen_high = '0;
    traffic_phase(words);
    high_after_reset = seen_high;

    reset_under_traffic(words, reset_cycles);
    idle_phase(idle_cycles / 3);
    seen_high = '0;
    traffic_phase(words / 2);
    @(negedge clk);
    checking = 0;

    // Every control output went high in both traffic phases, so the
    // checks saw it move.
    for (int i = 0; i < CONTROLS; i++) begin
      if (!high_after_reset[i] || !seen_high[i]) begin
        fail($sformatf("%s never went high in traffic", CONTROL_NAMES[i]));
        failed_checks++;
      end
    end

    $display("reset_x: %0d checks in reset, %0d idle, %0d with traffic", reset_checks, idle_checks,
             traffic_checks);
    $display("reset_x: %0d passed, %0d failed", checks - failed_checks, failed_checks);
    if (failures > 0) $error("reset_x: %0d failures", failures);
    $finish;
  end

endmodule
