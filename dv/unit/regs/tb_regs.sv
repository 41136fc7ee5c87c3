// Unit testbench of the register block against a cycle-based register model
module tb_regs #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1
);

  `include "acf_defs.vh"

  localparam logic [31:0] ID_VALUE = 32'hACF0_0100;
  localparam int STATS = 6;
  localparam int BINS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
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
  logic reg_rx_pend_valid;
  logic [CODE_W-1:0] reg_rx_pend_code;
  logic ing_code_take;
  logic [CODE_W-1:0] ing_code_active;
  logic reg_tx_pend_valid;
  logic [CODE_W-1:0] reg_tx_pend_code;
  logic enc_code_take;
  logic [CODE_W-1:0] enc_code_active;
  logic cor_sts_valid;
  logic cor_sts_uncorr;
  logic cor_sts_detect;
  logic cor_sts_cut;
  logic [L_W-1:0] cor_sts_symbols;
  logic [BITCNT_W-1:0] cor_sts_bits;
  logic ing_stray_s1;

  always #5 clk = ~clk;

  acf_regs #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(ing_code_take),
      .ing_code_active(ing_code_active),
      .reg_tx_pend_valid(reg_tx_pend_valid),
      .reg_tx_pend_code(reg_tx_pend_code),
      .enc_code_take(enc_code_take),
      .enc_code_active(enc_code_active),
      .cor_sts_valid(cor_sts_valid),
      .cor_sts_uncorr(cor_sts_uncorr),
      .cor_sts_detect(cor_sts_detect),
      .cor_sts_cut(cor_sts_cut),
      .cor_sts_symbols(cor_sts_symbols),
      .cor_sts_bits(cor_sts_bits),
      .ing_stray_s1(ing_stray_s1)
  );

  // Random source, identical in every simulator
  int unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd(int range);
    int unsigned limit;
    limit = range;
    return int'(rnd32() % limit);
  endfunction

  // Register model, stepped at every clock edge
  logic [31:0] m_rx_code;
  logic [31:0] m_tx_code;
  logic m_rx_pend;
  logic m_tx_pend;
  logic m_cfg_err;
  logic m_seen;
  logic m_ready;
  logic m_error;
  logic [31:0] m_rdata;
  logic [15:0] m_capture;
  logic [47:0] m_stat[STATS];
  logic [47:0] m_hist[BINS];
  logic m_clear;
  logic m_ev_valid;
  logic m_ev_uncorr;
  logic m_ev_cut;
  logic m_ev_stray;
  logic [L_W-1:0] m_ev_symbols;
  logic [BITCNT_W-1:0] m_ev_bits;
  int errors;
  int checks;
  int cycles_failed;

  function automatic logic [31:0] default_code();
    return code_word(N_MAX, T_MAX, T_MAX, 1'b0);
  endfunction

  function automatic logic [CODE_W-1:0] to_code(logic [31:0] image);
    logic [CODE_W-1:0] code;
    code = '0;
    code[CD_N+:N_W] = image[N_W-1:0];
    code[CD_T+:T_W] = image[16+:T_W];
    code[CD_LIM+:T_W] = image[24+:T_W];
    code[CD_DET] = image[31];
    return code;
  endfunction

  function automatic logic [31:0] to_image(logic [CODE_W-1:0] code, bit with_limit);
    logic [31:0] image;
    image = '0;
    image[9:0] = 10'(code[CD_N+:N_W]);
    image[19:16] = 4'(code[CD_T+:T_W]);
    if (with_limit) begin
      image[27:24] = 4'(code[CD_LIM+:T_W]);
      image[31] = code[CD_DET];
    end
    return image;
  endfunction

  function automatic bit legal(logic [31:0] image, bit receive);
    int n;
    int t;
    int limit;
    n = int'(image[9:0]);
    t = int'(image[19:16]);
    limit = int'(image[27:24]);
    if (t < 1 || t > T_MAX || n > N_MAX || n <= LANES * t) return 1'b0;
    if (receive && limit > t) return 1'b0;
    if (receive && image[31] && DETECT_EN == 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[i*8+:8] = strb[i] ? data[i*8+:8] : old_value[i*8+:8];
    return value;
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    int word;
    word = int'(addr) & ~3;
    if (word <= 'h01C) return 1'b1;
    if (word >= 'h040 && word < 'h070) return 1'b1;
    if (word >= 'h080 && word < 'h100) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [47:0] counter_at(int word);
    if (word >= 'h080) return (HISTOGRAM_EN != 0) ? m_hist[(word-'h080)/8] : 48'd0;
    return m_stat[(word-'h040)/8];
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int word;
    word = int'(addr) & ~3;
    case (word)
      'h000: return ID_VALUE;
      'h004:
      return {8'(SYM_W), 8'(T_MAX), 8'(LANES), 3'd0, 1'(FCR), 1'(HISTOGRAM_EN != 0),
              1'(DETECT_EN != 0), 1'(ENCODER_EN != 0), 1'(ERASURE_EN != 0)};
      'h008: return 32'd0;
      'h00C: return {29'd0, m_tx_pend, m_rx_pend, m_cfg_err};
      'h010: return m_rx_code;
      'h014: return to_image(ing_code_active, 1'b1);
      'h018: return m_tx_code;
      'h01C: return to_image(enc_code_active, 1'b0);
      default: begin
        if (word % 8 == 0) return counter_at(word) [31:0];
        return {16'd0, m_capture};
      end
    endcase
  endfunction

  task automatic model_reset();
    m_rx_code = default_code();
    m_tx_code = default_code() & 32'h00FF_FFFF;
    m_rx_pend = 1'b0;
    m_tx_pend = 1'b0;
    m_cfg_err = 1'b0;
    m_seen = 1'b0;
    m_ready = 1'b0;
    m_error = 1'b0;
    m_rdata = '0;
    m_capture = '0;
    for (int i = 0; i < STATS; i++) m_stat[i] = '0;
    for (int i = 0; i < BINS; i++) m_hist[i] = '0;
    m_clear = 1'b0;
    m_ev_valid = 1'b0;
    m_ev_stray = 1'b0;
  endtask

  task automatic model_step();
    bit first;
    bit done;
    bit clear;
    bit clear_late;
    bit rx_new;
    bit tx_new;
    int word;
    int bin;
    logic [31:0] merged;

    first = psel && penable && m_seen && !m_ready;
    done = psel && penable && m_ready;
    word = int'(paddr) & ~3;
    clear = 1'b0;
    rx_new = 1'b0;
    tx_new = 1'b0;

    // Read data is taken in the first access cycle, before this edge's updates
    if (first) begin
      m_error = !is_mapped(paddr);
      m_rdata = (pwrite || m_error) ? 32'd0 : model_read(paddr);
      if (!pwrite && !m_error && word >= 'h040 && word % 8 == 0)
        m_capture = counter_at(word) [47:32];
    end

    // Writes complete with pready
    if (done && pwrite && is_mapped(paddr)) begin
      case (word)
        'h008: clear = pstrb[0] && pwdata[0];
        'h00C: if (pstrb[0] && pwdata[0]) m_cfg_err = 1'b0;
        'h010: begin
          merged = merge(m_rx_code, pwdata, pstrb) & 32'h8F0F_03FF;
          if (legal(merged, 1'b1)) begin
            m_rx_code = merged;
            rx_new = 1'b1;
          end else m_cfg_err = 1'b1;
        end
        'h018: begin
          merged = merge(m_tx_code, pwdata, pstrb) & 32'h000F_03FF;
          if (legal(merged, 1'b0)) begin
            m_tx_code = merged;
            tx_new = ENCODER_EN != 0;
          end else m_cfg_err = 1'b1;
        end
        default: ;
      endcase
    end
    if (ing_code_take) m_rx_pend = 1'b0;
    if (rx_new) m_rx_pend = 1'b1;
    if (enc_code_take) m_tx_pend = 1'b0;
    if (tx_new) m_tx_pend = 1'b1;

    // Counters see the events and CLEAR one cycle late
    clear_late = m_clear;
    m_clear = clear;
    clear = clear_late;
    if (clear) begin
      for (int i = 0; i < STATS; i++) m_stat[i] = '0;
      for (int i = 0; i < BINS; i++) m_hist[i] = '0;
    end else begin
      if (m_ev_valid) begin
        m_stat[0] += 1;
        if (!m_ev_uncorr && m_ev_symbols != 0) m_stat[1] += 1;
        if (m_ev_uncorr) m_stat[2] += 1;
        m_stat[3] += 48'(m_ev_symbols);
        m_stat[4] += 48'(m_ev_bits);
        if (m_ev_cut) m_stat[5] += 1;
        if (!m_ev_uncorr) begin
          bin = (int'(m_ev_symbols) >= BINS - 1) ? BINS - 1 : int'(m_ev_symbols);
          m_hist[bin] += 1;
        end
      end
      if (m_ev_stray) m_stat[5] += 1;
    end
    m_ev_valid = cor_sts_valid;
    m_ev_uncorr = cor_sts_uncorr;
    m_ev_cut = cor_sts_cut;
    m_ev_symbols = cor_sts_symbols;
    m_ev_bits = cor_sts_bits;
    m_ev_stray = ing_stray_s1;

    if (psel && !penable) m_seen = 1'b1;
    else if (done) m_seen = 1'b0;
    m_ready = first;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endtask

  // Outputs against the model after every edge, clear of the stimulus updates
  always @(negedge clk) begin
    int errors_before;
    #1;
    errors_before = errors;
    checks++;
    if (pready !== m_ready) fail($sformatf("pready %b, model %b", pready, m_ready));
    if (pready && pslverr !== m_error) fail($sformatf("pslverr %b at 0x%03x", pslverr, paddr));
    if (!pready && pslverr) fail("pslverr without pready");
    if (pready && !pwrite && prdata !== m_rdata)
      fail($sformatf("read 0x%03x: 0x%08x, model 0x%08x", paddr, prdata, m_rdata));
    if (reg_rx_pend_valid !== m_rx_pend) fail("receive pending flag");
    if (reg_rx_pend_valid && reg_rx_pend_code !== to_code(m_rx_code)) fail("receive pending code");
    if (reg_tx_pend_valid !== m_tx_pend) fail("transmit pending flag");
    if (reg_tx_pend_valid && reg_tx_pend_code[CD_LIM-1:0] !== to_code(m_tx_code) [CD_LIM-1:0])
      fail("transmit pending code");
    if (errors != errors_before) cycles_failed++;
  end

  // Statistics and code-take traffic
  int event_pct;
  int take_pct;
  bit max_bits;

  always @(negedge clk) begin
    if (!rst_n) begin
      cor_sts_valid <= 1'b0;
      ing_stray_s1 <= 1'b0;
      ing_code_take <= 1'b0;
      enc_code_take <= 1'b0;
    end else begin
      cor_sts_valid <= rnd(100) < event_pct;
      cor_sts_uncorr <= rnd(4) == 0;
      cor_sts_detect <= rnd(4) == 0;
      cor_sts_cut <= rnd(8) == 0;
      cor_sts_symbols <= (rnd(3) == 0) ? L_W'(rnd(2 * T_MAX + 1)) : L_W'(rnd(3));
      cor_sts_bits <= max_bits ? '1 : BITCNT_W'(rnd(1 << BITCNT_W));
      ing_stray_s1 <= rnd(100) < event_pct / 4;
      ing_code_take <= reg_rx_pend_valid && (rnd(100) < take_pct);
      enc_code_take <= reg_tx_pend_valid && (rnd(100) < take_pct);
      if (ing_code_take) ing_code_active <= reg_rx_pend_code;
      if (enc_code_take) enc_code_active <= reg_tx_pend_code;
    end
  end

  // APB master, one access per call, back to back unless idle cycles are asked for
  int waits_seen;

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output bit error);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : rnd32();
    pstrb = write ? strb : 4'(rnd(16));
    pprot = 3'(rnd(8));
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    while (!pready && waits < 4) begin
      waits++;
      @(negedge clk);
    end
    if (waits != 1) fail($sformatf("access to 0x%03x took %0d wait states", addr, waits));
    waits_seen += waits;
    rdata = prdata;
    error = pslverr;
  endtask

  task automatic idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, strb, rdata, error);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    apb(1'b0, addr, 32'd0, 4'd0, rdata, error);
  endtask

  function automatic logic [31:0] code_word(int n, int t, int limit, bit detect);
    return {detect, 3'd0, 4'(limit), 4'd0, 4'(t), 6'd0, 10'(n)};
  endfunction

  // Directed checks
  task automatic check_defaults();
    logic [31:0] value;
    for (int addr = 0; addr < 'h100; addr += 4) begin
      read_reg(12'(addr), value);
      if (addr >= 'h040 && value != 0) fail($sformatf("counter 0x%03x not zero", addr));
    end
  endtask

  task automatic check_unmapped();
    logic [31:0] value;
    bit error;
    int unmapped[$];
    int read_only[$];
    unmapped = '{'h020, 'h024, 'h03C, 'h070, 'h078, 'h07C, 'h100, 'h104, 'h800, 'hFFC};
    foreach (unmapped[i]) begin
      apb(1'b1, 12'(unmapped[i]), rnd32(), 4'hF, value, error);
      if (!error) fail($sformatf("write to 0x%03x without pslverr", unmapped[i]));
      apb(1'b0, 12'(unmapped[i]), 32'd0, 4'd0, value, error);
      if (!error) fail($sformatf("read of 0x%03x without pslverr", unmapped[i]));
    end
    // Read-only registers ignore writes without an error
    read_only = '{'h000, 'h004, 'h014, 'h01C, 'h040, 'h044, 'h068, 'h080, 'h0FC};
    foreach (read_only[i]) begin
      apb(1'b1, 12'(read_only[i]), rnd32(), 4'hF, value, error);
      if (error) fail($sformatf("write to read-only 0x%03x with pslverr", read_only[i]));
    end
  endtask

  task automatic check_codes();
    logic [31:0] value;
    // Boundaries for every t
    for (int t = 0; t <= 15; t++) begin
      write_reg(12'h010, code_word(LANES * t, t, t, 1'b0));
      write_reg(12'h010, code_word(LANES * t + 1, t, t, 1'b0));
      write_reg(12'h010, code_word(LANES * t + 1, t, t + 1, 1'b0));
      write_reg(12'h010, code_word(N_MAX, t, 0, 1'b1));
      write_reg(12'h010, code_word(N_MAX + 1, t, 0, 1'b0));
      write_reg(12'h018, code_word(LANES * t, t, 0, 1'b0));
      write_reg(12'h018, code_word(LANES * t + 1, t, 15, 1'b1));
      read_reg(12'h00C, value);
      if (value[0]) write_reg(12'h00C, 32'h1, 4'(rnd(2)));
    end
    // Byte strobes on top of the current value
    for (int i = 0; i < 200; i++) begin
      write_reg((rnd(2) == 0) ? 12'h010 : 12'h018, rnd32(), 4'(rnd(16)));
      if (rnd(4) == 0) write_reg(12'h00C, rnd32(), 4'(rnd(16)));
      if (rnd(4) == 0) read_reg(12'(rnd(8) * 4), value);
      if (rnd(8) == 0) idle(rnd(4));
    end
  endtask

  task automatic check_counters(int accesses);
    logic [31:0] value;
    for (int i = 0; i < accesses; i++) begin
      case (rnd(10))
        0: write_reg(12'h008, rnd32(), 4'(rnd(16)));
        1, 2, 3: begin
          int word;
          word = (rnd(2) == 0) ? 'h040 + 8 * rnd(STATS) : 'h080 + 8 * rnd(BINS);
          read_reg(12'(word), value);
          if (rnd(4) != 0) idle(rnd(3));
          read_reg(12'(word + 4), value);
        end
        4: read_reg(12'h00C, value);
        5: write_reg(12'h010, code_word(LANES * 3 + 1 + rnd(N_MAX - LANES * 3), 3, rnd(4), 1'(rnd(2))));
        6: write_reg(12'h018, code_word(LANES * 5 + 1 + rnd(N_MAX - LANES * 5), 5, 0, 1'b0));
        default: idle(rnd(6));
      endcase
    end
  endtask

  // Many large events, then the low and high halves across the carry
  task automatic check_carry(int cycles);
    logic [31:0] value;
    logic [31:0] low;
    event_pct = 100;
    max_bits = 1'b1;
    idle(1);
    for (int i = 0; i < cycles; i += 1024) idle(1024);
    max_bits = 1'b0;
    read_reg(12'h060, low);
    read_reg(12'h064, value);
    $display("tb_regs: CORR_BITS reached 0x%04x_%08x", value[15:0], low);
    if (value == 0) fail("no carry into the high half of CORR_BITS");
    // The capture is shared, so a high read returns the last low read of any counter
    for (int i = 0; i < 40; i++) begin
      read_reg(12'h060, value);
      idle(rnd(20));
      read_reg(12'h064, value);
      read_reg(12'(((rnd(2) == 0) ? 'h040 + 8 * rnd(STATS) : 'h080 + 8 * rnd(BINS)) + 4), value);
      if (rnd(2) == 0) read_reg(12'(8 * rnd(STATS) + 'h040), value);
      read_reg(12'(8 * rnd(STATS) + 'h044), value);
    end
    event_pct = 30;
  endtask

  task automatic reset_in_traffic();
    logic [31:0] value;
    bit error;
    int saved_pct;
    saved_pct = event_pct;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h040;
    @(negedge clk);
    penable = 1'b1;
    rst_n = 1'b0;
    event_pct = 0;
    repeat (1 + rnd(4)) begin
      @(negedge clk);
      if (pready) fail("pready during reset");
    end
    // The access that was cut by reset must not complete
    rst_n = 1'b1;
    apb(1'b0, 12'h040, 32'd0, 4'd0, value, error);
    if (value != 0) fail("WORDS not zero after reset");
    check_defaults();
    event_pct = saved_pct;
  endtask

  // An access phase held through the end of reset has no setup phase after
  // reset, so it must stay unanswered until the master starts a new transfer
  task automatic access_across_reset();
    logic [31:0] value;
    bit error;
    int saved_pct;
    saved_pct = event_pct;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b0;
    paddr = 12'h000;
    rst_n = 1'b0;
    event_pct = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3 + rnd(4)) begin
      @(negedge clk);
      if (pready) fail("pready for an access phase whose setup phase was in reset");
    end

    apb(1'b0, 12'h000, 32'd0, 4'd0, value, error);
    if (error || value != ID_VALUE) fail("ID read after an access phase held through reset");
    event_pct = saved_pct;
  endtask

  initial begin
    int seed;
    int carry_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() & 32'h7fff_ffff);
    if (!$value$plusargs("carry_cycles=%d", carry_cycles)) carry_cycles = 8_500_000;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101 + 1);
    errors = 0;
    checks = 0;
    cycles_failed = 0;
    waits_seen = 0;
    event_pct = 0;
    take_pct = 30;
    max_bits = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cor_sts_uncorr = 1'b0;
    cor_sts_detect = 1'b0;
    cor_sts_cut = 1'b0;
    cor_sts_symbols = '0;
    cor_sts_bits = '0;
    ing_code_active = to_code(default_code());
    enc_code_active = to_code(default_code() & 32'h00FF_FFFF);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // An access in the first cycle after reset
    check_defaults();
    check_unmapped();
    check_codes();
    event_pct = 30;
    check_counters(2000);
    reset_in_traffic();
    access_across_reset();
    check_counters(1000);
    if (carry_cycles > 0) check_carry(carry_cycles);
    check_counters(500);
    reset_in_traffic();
    check_counters(500);
    idle(4);

    $display("tb_regs: seed %0d, %0d wait states", seed, waits_seen);
    // Failures of directed steps are charged to the cycle checks
    if (errors > cycles_failed) cycles_failed = errors;
    if (checks == 0) cycles_failed = 1;
    $display("tb_regs: %0d passed, %0d failed", checks - cycles_failed, cycles_failed);
    $finish;
  end

endmodule
