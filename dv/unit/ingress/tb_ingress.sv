// Ingress unit testbench with its own framing and field model

module tb_ingress;

  parameter integer ERASURE_EN = 1;
  parameter integer ENCODER_EN = 1;
  parameter integer DETECT_EN = 1;
  parameter integer HISTOGRAM_EN = 1;

  parameter integer SYM_W = 10;
  parameter integer LANES = 32;
  parameter integer T_MAX = 15;
  parameter integer N_MAX = 544;
  parameter integer FIELD_POLY = 'h409;
  localparam integer FCR = 0;
  localparam bit HAS_528 = N_MAX >= 528 && T_MAX >= 7;

  `include "acf_defs.vh"

  localparam integer LIST_W = NSYN * SYM_W;
  localparam integer ORDER = (1 << SYM_W) - 1;
  localparam integer MAX_ERRORS = 20;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rx_in_valid = 1'b0;
  logic rx_in_soc = 1'b0;
  logic [DATA_W-1:0] rx_in_data = '0;
  logic [LANES-1:0] rx_in_erase = '0;
  logic reg_rx_pend_valid = 1'b0;
  logic [CODE_W-1:0] reg_rx_pend_code = '0;
  wire ing_code_take;
  wire [CODE_W-1:0] ing_code_active;
  wire [TS_W-1:0] ing_ts_now;
  wire ing_row_wr_s1;
  wire [ROW_W-1:0] ing_row_addr_s1;
  wire [DATA_W-1:0] ing_row_data_s1;
  wire ing_row_first_s1;
  wire ing_row_detect_s1;
  wire [TS_W-1:0] ing_row_ts_s1;
  wire ing_stray_s1;
  wire ing_beat_valid_s2;
  wire ing_beat_first_s2;
  wire [DATA_W-1:0] ing_beat_data_s2;
  wire ing_wend_valid_s2;
  wire [WD_W-1:0] ing_wend_desc_s2;
  wire [LIST_W-1:0] ing_wend_eras_s2;

  acf_ingress #(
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
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(rx_in_data),
      .rx_in_erase(rx_in_erase),
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(ing_code_take),
      .ing_code_active(ing_code_active),
      .ing_ts_now(ing_ts_now),
      .ing_row_wr_s1(ing_row_wr_s1),
      .ing_row_addr_s1(ing_row_addr_s1),
      .ing_row_data_s1(ing_row_data_s1),
      .ing_row_first_s1(ing_row_first_s1),
      .ing_row_detect_s1(ing_row_detect_s1),
      .ing_row_ts_s1(ing_row_ts_s1),
      .ing_stray_s1(ing_stray_s1),
      .ing_beat_valid_s2(ing_beat_valid_s2),
      .ing_beat_first_s2(ing_beat_first_s2),
      .ing_beat_data_s2(ing_beat_data_s2),
      .ing_wend_valid_s2(ing_wend_valid_s2),
      .ing_wend_desc_s2(ing_wend_desc_s2),
      .ing_wend_eras_s2(ing_wend_eras_s2)
  );

  always #5 clk = ~clk;

  // Random source, identical in every simulator
  logic [63:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // Field tables from the polynomial
  int gf_exp[0:ORDER-1];

  task automatic build_field();
    int value;
    value = 1;
    for (int e = 0; e < ORDER; e++) begin
      gf_exp[e] = value;
      value = value << 1;
      if ((value & (1 << SYM_W)) != 0) value ^= FIELD_POLY;
    end
  endtask

  function automatic int alpha_pow(int e);
    int r;
    r = e % ORDER;
    if (r < 0) r += ORDER;
    return gf_exp[r];
  endfunction

  // Codes
  typedef struct {
    int n;
    int t;
    int lim;
    int det;
  } code_t;

  function automatic code_t default_code();
    code_t c;
    c.n = N_MAX;
    c.t = T_MAX;
    c.lim = T_MAX;
    c.det = 0;
    return c;
  endfunction

  function automatic logic [CODE_W-1:0] pack_code(code_t c);
    logic [CODE_W-1:0] bits;
    bits = '0;
    bits[CD_N+:N_W] = N_W'(c.n);
    bits[CD_T+:T_W] = T_W'(c.t);
    bits[CD_LIM+:T_W] = T_W'(c.lim);
    bits[CD_DET] = c.det[0];
    return bits;
  endfunction

  function automatic int beats_of(int n);
    return (n + LANES - 1) / LANES;
  endfunction

  function automatic code_t random_code();
    code_t c;
    int pick;
    c.t = rnd_range(1, T_MAX);
    pick = rnd_range(0, 9);
    if (pick == 0) c.n = LANES * c.t + 1;
    else if (pick == 1) c.n = N_MAX;
    else if (pick == 2) c.n = LANES * beats_of(rnd_range(LANES * c.t + 1, N_MAX));
    else if (pick == 3 && c.t <= 7 && HAS_528) begin
      c.t = 7;
      c.n = 528;
    end else c.n = rnd_range(LANES * c.t + 1, N_MAX);
    if (c.n > N_MAX) c.n = N_MAX;
    c.lim = rnd_range(0, c.t);
    c.det = (DETECT_EN != 0 && chance(20)) ? 1 : 0;
    return c;
  endfunction

  // Expected outputs, by cycle modulo 4
  typedef struct {
    bit wr;
    int addr;
    logic [DATA_W-1:0] data;
    bit first;
    bit det;
    int ts;
    bit stray;
  } row_expect_t;

  typedef struct {
    bit beat;
    bit first;
    logic [DATA_W-1:0] data;
    bit wend;
    int seq;
    int vts;
    int k;
    int row;
    code_t code;
    int b;
    int pad;
    bit cut;
    int f;
    bit iter;
    int slot;
    int eras[NSYN];
  } s2_expect_t;

  row_expect_t row_expect[4];
  s2_expect_t s2_expect[4];

  // Model state
  int cycle;
  bit seen;
  bit open;
  int count;
  int row_ptr;
  int seq;
  int slot;
  code_t act;
  code_t word;
  int word_row;
  int word_f;
  int word_eras[NSYN];
  bit pend_valid;
  code_t pend;

  // Score
  int run_cycle;
  int errors;
  int checks;
  int n_complete;
  int n_cut;
  int n_stray;
  int n_before_soc;
  int n_take;
  int n_take_write;
  int n_padded;
  int n_528;
  int n_saturated;
  int n_full_list;
  int n_pad_erased;
  int n_soc_run;
  int n_reset_mid;
  int n_gap_in_word;
  int n_iter;
  int n_det;
  int t_seen[T_MAX+1];

  function automatic void clear_row_expect(int slot_index);
    row_expect[slot_index] = '{default: 0};
  endfunction

  function automatic void clear_s2_expect(int slot_index);
    s2_expect[slot_index].beat = 0;
    s2_expect[slot_index].wend = 0;
  endfunction

  task automatic model_reset();
    seen = 0;
    open = 0;
    count = 0;
    row_ptr = 0;
    seq = 0;
    slot = 0;
    act = default_code();
    word = default_code();
    word_row = 0;
    word_f = 0;
    pend_valid = 0;
    cycle = 0;
    for (int i = 0; i < 4; i++) begin
      clear_row_expect(i);
      clear_s2_expect(i);
    end
  endtask

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) $error("cycle %0d (%0d after reset): %s", run_cycle, cycle, what);
  endfunction

  // Record of the open word, built at its end
  function automatic void fill_record(int at, bit cut, int k, int vts);
    s2_expect_t e;
    e = s2_expect[at];
    e.wend = 1;
    e.seq = seq;
    e.vts = vts & ((1 << TS_W) - 1);
    e.k = k;
    e.row = word_row;
    e.code = word;
    e.b = beats_of(word.n);
    e.pad = LANES * e.b - word.n;
    e.cut = cut;
    e.f = word_f;
    e.iter = word.det == 0 && !cut && (word_f <= 2 * word.t);
    e.slot = slot & ((1 << SLOT_W) - 1);
    for (int j = 0; j < NSYN; j++) e.eras[j] = (j < word_f) ? word_eras[j] : 0;
    s2_expect[at] = e;
    seq = (seq + 1) & ((1 << SEQ_W) - 1);
    if (e.iter) begin
      slot++;
      n_iter++;
    end
    if (word.det != 0) n_det++;
    if (cut) n_cut++;
    else begin
      n_complete++;
      t_seen[word.t]++;
      if (word.n == 528 && word.t == 7) n_528++;
      if (e.pad != 0) n_padded++;
    end
    if (word_f == NSYN + 1) n_saturated++;
    if (word_f >= NSYN) n_full_list++;
  endfunction

  // One port cycle through the model
  task automatic model_step(bit valid, bit soc, logic [DATA_W-1:0] data, logic [LANES-1:0] erase);
    int at_s1;
    int at_s2;
    int beat;
    int b;
    int pad;
    bit last;
    at_s1 = (cycle + 1) % 4;
    at_s2 = (cycle + 2) % 4;
    clear_row_expect(at_s1);
    clear_s2_expect(at_s2);

    if (valid && soc) begin
      if (open) fill_record(at_s2, 1, count, cycle - count);
      if (pend_valid) begin
        act = pend;
        n_take++;
      end
      word = act;
      word_row = row_ptr;
      word_f = 0;
      for (int j = 0; j < NSYN; j++) word_eras[j] = 0;
      seen = 1;
      open = 1;
      count = 0;
    end else if (valid && !open) begin
      if (seen) begin
        row_expect[at_s1].stray = 1;
        n_stray++;
      end else n_before_soc++;
      return;
    end else if (!valid) begin
      if (open && count > 0) n_gap_in_word++;
      return;
    end

    beat = count;
    b = beats_of(word.n);
    pad = LANES * b - word.n;
    last = (beat == b - 1);

    row_expect[at_s1].wr = 1;
    row_expect[at_s1].addr = row_ptr;
    row_expect[at_s1].data = data;
    row_expect[at_s1].first = soc;
    row_expect[at_s1].det = word.det[0];
    row_expect[at_s1].ts = cycle & ((1 << TS_W) - 1);
    row_ptr = (row_ptr + 1) & ((1 << ROW_W) - 1);

    s2_expect[at_s2].beat = 1;
    s2_expect[at_s2].first = soc;
    s2_expect[at_s2].data = data;
    for (int lane = 0; lane < LANES; lane++) begin
      bit is_pad;
      is_pad = last && (lane >= LANES - pad);
      if (is_pad) s2_expect[at_s2].data[lane*SYM_W+:SYM_W] = '0;
      if (erase[lane] && is_pad) n_pad_erased++;
      if (ERASURE_EN != 0 && erase[lane] && !is_pad) begin
        int degree;
        degree = word.n - 1 - (LANES * beat + lane);
        if (word_f < NSYN) word_eras[word_f] = alpha_pow(degree);
        if (word_f < NSYN + 1) word_f++;
      end
    end

    count++;
    if (last) begin
      fill_record(at_s2, 0, count, cycle - count + 1);
      open = 0;
    end
  endtask

  // Compare the DUT outputs of this cycle
  task automatic check_outputs();
    row_expect_t r;
    s2_expect_t s;
    int at;
    at = cycle % 4;
    r = row_expect[at];
    s = s2_expect[at];
    checks++;

    if (ing_ts_now !== TS_W'(cycle)) fail($sformatf("ts_now %0d, expected %0d", ing_ts_now, cycle % 256));
    if (ing_code_active !== pack_code(act)) fail("active code");
    if (ing_stray_s1 !== r.stray) fail($sformatf("stray %b, expected %b", ing_stray_s1, r.stray));
    if (ing_row_wr_s1 !== r.wr) fail($sformatf("row write %b, expected %b", ing_row_wr_s1, r.wr));
    else if (r.wr) begin
      if (ing_row_addr_s1 !== ROW_W'(r.addr)) fail("row address");
      if (ing_row_data_s1 !== r.data) fail("row data");
      if (ing_row_first_s1 !== r.first) fail("row first flag");
      if (ing_row_detect_s1 !== r.det) fail("row detect flag");
      if (ing_row_ts_s1 !== TS_W'(r.ts)) fail("row arrival time");
    end

    if (ing_beat_valid_s2 !== s.beat) fail($sformatf("beat valid %b, expected %b", ing_beat_valid_s2, s.beat));
    else if (s.beat) begin
      if (ing_beat_first_s2 !== s.first) fail("beat first flag");
      if (ing_beat_data_s2 !== s.data) fail("beat data");
    end

    if (ing_wend_valid_s2 !== s.wend) fail($sformatf("record valid %b, expected %b", ing_wend_valid_s2, s.wend));
    else if (s.wend) check_record(s);
  endtask

  task automatic check_record(s2_expect_t s);
    logic [WD_W-1:0] d;
    d = ing_wend_desc_s2;
    if (d[WD_SEQ+:SEQ_W] !== SEQ_W'(s.seq)) fail($sformatf("SEQ %0d, expected %0d", d[WD_SEQ+:SEQ_W], s.seq));
    if (d[WD_VTS+:TS_W] !== TS_W'(s.vts)) fail($sformatf("VTS %0d, expected %0d", d[WD_VTS+:TS_W], s.vts));
    if (d[WD_K+:BEAT_W] !== BEAT_W'(s.k)) fail($sformatf("K %0d, expected %0d", d[WD_K+:BEAT_W], s.k));
    if (d[WD_ROW+:ROW_W] !== ROW_W'(s.row)) fail("ROW");
    if (d[WD_N+:N_W] !== N_W'(s.code.n)) fail("N");
    if (d[WD_T+:T_W] !== T_W'(s.code.t)) fail("T");
    if (d[WD_LIM+:T_W] !== T_W'(s.code.lim)) fail("LIM");
    if (d[WD_DET] !== s.code.det[0]) fail("DET");
    if (d[WD_B+:BEAT_W] !== BEAT_W'(s.b)) fail("B");
    if (d[WD_PAD+:LANE_W] !== LANE_W'(s.pad)) fail("PAD");
    if (d[WD_CUT] !== s.cut) fail("CUT");
    if (d[WD_F+:F_W] !== F_W'(s.f)) fail($sformatf("F %0d, expected %0d", d[WD_F+:F_W], s.f));
    if (d[WD_ITER] !== s.iter) fail("ITER");
    if (d[WD_SLOT+:SLOT_W] !== SLOT_W'(s.slot)) fail("SLOT");
    for (int j = 0; j < NSYN; j++) begin
      if (ing_wend_eras_s2[j*SYM_W+:SYM_W] !== SYM_W'(s.eras[j]))
        fail($sformatf("erasure %0d is %0h, expected %0h", j, ing_wend_eras_s2[j*SYM_W+:SYM_W], s.eras[j]));
    end
  endtask

  // Idle checks while reset is asserted
  task automatic check_in_reset();
    checks++;
    if (ing_ts_now !== '0) fail("ts_now in reset");
    if (ing_row_wr_s1 !== 1'b0 || ing_stray_s1 !== 1'b0) fail("row write in reset");
    if (ing_beat_valid_s2 !== 1'b0 || ing_wend_valid_s2 !== 1'b0) fail("beat or record in reset");
    if (ing_code_active !== pack_code(default_code())) fail("active code in reset");
  endtask

  // Traffic shape, redrawn per phase
  int gap_pct;
  int cut_pct;
  int stray_pct;
  int idle_pct;
  int write_pct;
  int erase_mode;
  int soc_run;
  int pre_soc_beats;
  int reset_per_mille;

  task automatic new_phase();
    gap_pct = chance(30) ? 0 : rnd_range(0, 40);
    cut_pct = chance(40) ? 0 : rnd_range(1, 10);
    stray_pct = chance(50) ? 0 : rnd_range(1, 20);
    idle_pct = rnd_range(0, 50);
    write_pct = chance(30) ? 0 : rnd_range(1, 30);
    erase_mode = rnd_range(0, 4);
    reset_per_mille = chance(70) ? 0 : rnd_range(1, 3);
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int lane = 0; lane < LANES; lane++) d[lane*SYM_W+:SYM_W] = SYM_W'(rnd());
    return d;
  endfunction

  function automatic logic [LANES-1:0] random_erase();
    logic [LANES-1:0] m;
    m = '0;
    case (erase_mode)
      0: m = '0;
      1: for (int lane = 0; lane < LANES; lane++) m[lane] = (rnd() % 32) == 0;
      2: for (int lane = 0; lane < LANES; lane++) m[lane] = (rnd() % 4) == 0;
      3: m = chance(50) ? '1 : rnd();
      default: m = chance(80) ? '0 : LANES'(rnd()) & LANES'(rnd());
    endcase
    return m;
  endfunction

  // Next port cycle, from the model state after the current one
  bit next_valid;
  bit next_soc;
  logic [DATA_W-1:0] next_data;
  logic [LANES-1:0] next_erase;
  bit next_write;
  code_t next_code;

  task automatic plan_next();
    next_valid = 0;
    next_soc = 0;
    next_write = 0;
    if (soc_run > 0) begin
      soc_run--;
      next_valid = !chance(gap_pct);
      next_soc = 1;
    end else if (open) begin
      if (chance(gap_pct)) next_valid = 0;
      else begin
        next_valid = 1;
        next_soc = chance(cut_pct);
      end
    end else if (pre_soc_beats > 0) begin
      pre_soc_beats--;
      next_valid = 1;
    end else if (chance(idle_pct)) next_valid = 0;
    else begin
      next_valid = 1;
      next_soc = !chance(stray_pct);
      if (chance(1)) begin
        soc_run = rnd_range(2, 40);
        n_soc_run++;
      end
    end
    if (!next_valid) next_soc = chance(30);
    next_data = random_data();
    next_erase = random_erase();
    if (chance(write_pct) || (next_valid && next_soc && pend_valid && chance(20))) begin
      next_write = 1;
      next_code = random_code();
    end
  endtask

  // Stand-in for the register block. A write lands at the end of its cycle
  // and wins over a take in the same cycle.
  task automatic update_pending(bit write, code_t code, bit take);
    if (write) begin
      if (take) n_take_write++;
      pend = code;
      pend_valid = 1;
    end else if (take) pend_valid = 0;
  endtask

  int cycles;
  longint unsigned seed;
  bit in_reset;
  int reset_left;

  initial begin
    cycles = 40000;
    seed = 1;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hD1B5_4A32_D192_ED03);
    if (rng_state == 0) rng_state = 1;
    build_field();
    model_reset();
    new_phase();
    soc_run = 0;
    pre_soc_beats = 0;
    errors = 0;
    checks = 0;

    // Traffic during the first reset must be ignored
    in_reset = 1;
    reset_left = 4;
    next_valid = 0;
    next_soc = 0;
    next_write = 0;

    for (int c = 0; c < cycles; c++) begin
      run_cycle = c;
      @(posedge clk);
      #1;
      if (!in_reset && reset_per_mille != 0 && (rnd() % 1000) < reset_per_mille) begin
        in_reset = 1;
        reset_left = rnd_range(1, 4);
        if (open) n_reset_mid++;
      end
      rst_n = !in_reset;
      rx_in_valid = next_valid;
      rx_in_soc = next_soc;
      rx_in_data = next_data;
      rx_in_erase = next_erase;
      reg_rx_pend_valid = pend_valid;
      reg_rx_pend_code = pack_code(pend);

      @(negedge clk);
      if (in_reset) begin
        check_in_reset();
        model_reset();
        soc_run = 0;
        reset_left--;
        if (reset_left == 0) in_reset = 0;
        next_valid = chance(50);
        next_soc = chance(50);
        next_data = random_data();
        next_erase = random_erase();
        next_write = 0;
        if (!in_reset) begin
          pre_soc_beats = (c < 8 || chance(30)) ? rnd_range(1, 3) : 0;
          next_valid = pre_soc_beats != 0 || chance(50);
          next_soc = pre_soc_beats == 0;
          if (pre_soc_beats != 0) pre_soc_beats--;
        end
        continue;
      end

      begin
        bit take;
        take = rx_in_valid && rx_in_soc && pend_valid;
        check_outputs();
        if (ing_code_take !== take) fail($sformatf("code take %b, expected %b", ing_code_take, take));
        model_step(rx_in_valid, rx_in_soc, rx_in_data, rx_in_erase);
        update_pending(next_write, next_code, take);
      end
      cycle++;
      if (c % 2000 == 1999) new_phase();
      plan_next();
    end

    $display("tb_ingress seed %0d: %0d cycles, %0d checks, %0d errors", seed, cycles, checks, errors);
    $display("  words %0d complete, %0d cut, %0d iterated, %0d detect-only, %0d with pad, %0d of n = 528",
             n_complete, n_cut, n_iter, n_det, n_padded, n_528);
    $display("  beats before the first SOC %0d", n_before_soc);
    $display("  strays %0d, takes %0d (%0d with a write), SOC runs %0d, resets in a word %0d",
             n_stray, n_take, n_take_write, n_soc_run, n_reset_mid);
    $display("  F saturated %0d, list full %0d, pad lanes erased %0d, gaps in words %0d",
             n_saturated, n_full_list, n_pad_erased, n_gap_in_word);

    // Every case the traffic is meant to reach must have been reached
    if (cycles >= 20000) begin
      for (int t = 1; t <= T_MAX; t++) if (t_seen[t] == 0) fail($sformatf("no complete word with t = %0d", t));
      if (n_cut == 0) fail("no cut word");
      if (n_stray == 0) fail("no stray beat");
      if (n_before_soc == 0) fail("no beat before the first SOC after reset");
      if (n_take_write == 0) fail("no code write in a take cycle");
      if (n_padded == 0) fail("no word with pad lanes");
      if (HAS_528 && n_528 == 0) fail("no complete word of the n = 528, t = 7 code");
      if (n_soc_run == 0) fail("no run of SOC beats");
      if (n_gap_in_word == 0) fail("no gap inside a word");
      if (n_reset_mid == 0) fail("no reset inside a word");
      if (DETECT_EN != 0 && n_det == 0) fail("no detect-only word");
      if (ERASURE_EN != 0 && n_saturated == 0) fail("no word with F saturated");
      if (ERASURE_EN != 0 && n_pad_erased == 0) fail("no erasure flag on a pad lane");
    end

    $display("tb_ingress: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
