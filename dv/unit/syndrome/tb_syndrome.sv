// Syndrome unit testbench, with its own field arithmetic
module tb_syndrome #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer WORD_COUNT = 600
);

  `include "acf_defs.vh"

  localparam integer Q = (1 << SYM_W) - 1;
  localparam integer SYN_W = NSYN * SYM_W;
  localparam integer RESET_WORD = WORD_COUNT / 2;

  typedef struct packed {
    int unsigned due;
    logic cut;
    logic [WD_W-1:0] desc;
    logic [SYN_W-1:0] eras;
    logic [SYN_W-1:0] syn;
    logic zero;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_beat_valid = 1'b0;
  logic in_beat_first = 1'b0;
  logic [DATA_W-1:0] in_beat_data = '0;
  logic in_wend_valid = 1'b0;
  logic [WD_W-1:0] in_wend_desc = '0;
  logic [SYN_W-1:0] in_wend_eras = '0;
  wire syn_end_valid;
  wire [WD_W-1:0] syn_end_desc;
  wire syn_end_zero;
  wire syn_rec_valid;
  wire [WD_W-1:0] syn_rec_desc;
  wire [SYN_W-1:0] syn_rec_eras;
  wire [SYN_W-1:0] syn_rec_syn;

  acf_syndrome #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_beat_valid(in_beat_valid),
      .in_beat_first(in_beat_first),
      .in_beat_data(in_beat_data),
      .in_wend_valid(in_wend_valid),
      .in_wend_desc(in_wend_desc),
      .in_wend_eras(in_wend_eras),
      .syn_end_valid(syn_end_valid),
      .syn_end_desc(syn_end_desc),
      .syn_end_zero(syn_end_zero),
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .syn_rec_eras(syn_rec_eras),
      .syn_rec_syn(syn_rec_syn)
  );

  always #1 clk = ~clk;

  // Field tables
  int exp_table[0:2*Q];
  int log_table[  0:Q];

  function automatic int fmul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function automatic int apow(int e);
    e = e % Q;
    if (e < 0) e += Q;
    return exp_table[e];
  endfunction

  initial begin
    int x;
    x = 1;
    for (int i = 0; i < Q; i++) begin
      exp_table[i] = x;
      exp_table[i+Q] = x;
      log_table[x] = i;
      x = x << 1;
      if (x > Q) x = x ^ FIELD_POLY;
    end
    exp_table[2*Q] = exp_table[Q];
    log_table[0]   = 0;
  end

  // Scoreboard
  record_t expected[$];
  int unsigned cycle = 0;
  int checked = 0;
  int checked_syn = 0;
  int zero_seen = 0;
  int cut_seen = 0;
  int errors = 0;
  bit monitor_on = 1'b0;
  logic end_valid_prev = 1'b0;
  logic [WD_W-1:0] end_desc_prev;
  logic end_zero_prev;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (syn_rec_valid) begin
        $error("record during reset");
        errors++;
      end
    end else if (monitor_on) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        record_t rec;
        rec = expected.pop_front();
        checked++;
        if (!syn_rec_valid) begin
          $error("cycle %0d: missing record", cycle);
          errors++;
        end else if (end_valid_prev !== 1'b1 || end_desc_prev !== rec.desc) begin
          $error("cycle %0d: word end not given with its descriptor a cycle before the record",
                 cycle);
          errors++;
        end else begin
          if (syn_rec_desc !== rec.desc) begin
            $error("cycle %0d: descriptor %h, expected %h", cycle, syn_rec_desc, rec.desc);
            errors++;
          end
          if (ERASURE_EN != 0 && syn_rec_eras !== rec.eras) begin
            $error("cycle %0d: erasure list differs", cycle);
            errors++;
          end
          if (!rec.cut) begin
            checked_syn++;
            if (syn_rec_syn !== rec.syn) begin
              for (int j = 0; j < NSYN; j++) begin
                if (syn_rec_syn[j*SYM_W+:SYM_W] !== rec.syn[j*SYM_W+:SYM_W])
                  $error(
                      "cycle %0d: S_%0d = %h, expected %h",
                      cycle,
                      j,
                      syn_rec_syn[j*SYM_W+:SYM_W],
                      rec.syn[j*SYM_W+:SYM_W]
                  );
              end
              errors++;
            end
            if (end_zero_prev !== rec.zero) begin
              $error("cycle %0d: zero flag %b, expected %b", cycle, end_zero_prev, rec.zero);
              errors++;
            end
          end
        end
      end else if (syn_rec_valid !== 1'b0) begin
        $error("cycle %0d: unexpected record", cycle);
        errors++;
      end
    end
    end_valid_prev = syn_end_valid;
    end_desc_prev  = syn_end_desc;
    end_zero_prev  = syn_end_zero;
  end

  // Stimulus
  int sym[ N_MAX];
  int gen[NSYN+1];
  int rem[  NSYN];

  task automatic drive(input bit beat_valid, input bit beat_first, input logic [DATA_W-1:0] data,
                       input bit wend_valid, input logic [WD_W-1:0] desc,
                       input logic [SYN_W-1:0] eras);
    in_beat_valid <= beat_valid;
    in_beat_first <= beat_first;
    in_beat_data  <= data;
    in_wend_valid <= wend_valid;
    in_wend_desc  <= desc;
    in_wend_eras  <= eras;
    @(posedge clk);
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W; i += 32) data[i+:32] = $urandom;
    return data;
  endfunction

  // Systematic codeword of t over the first n symbols
  task automatic make_codeword(input int n, input int t);
    int fb;
    gen[0] = 1;
    for (int k = 1; k <= 2 * t; k++) gen[k] = 0;
    for (int j = 0; j < 2 * t; j++) begin
      for (int k = 2 * t; k > 0; k--) gen[k] = gen[k-1] ^ fmul(gen[k], apow(FCR + j));
      gen[0] = fmul(gen[0], apow(FCR + j));
    end
    for (int k = 0; k < 2 * t; k++) rem[k] = 0;
    for (int p = 0; p < n - 2 * t; p++) begin
      fb = sym[p] ^ rem[2*t-1];
      for (int k = 2 * t - 1; k > 0; k--) rem[k] = rem[k-1] ^ fmul(fb, gen[k]);
      rem[0] = fmul(fb, gen[0]);
    end
    for (int d = 0; d < 2 * t; d++) sym[n-1-d] = rem[d];
  endtask

  initial begin
    int seed;
    bit pending_cut;
    record_t cut_rec;
    logic [WD_W-1:0] cut_desc;
    logic [SYN_W-1:0] cut_eras;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_syndrome: seed %0d, FCR %0d", seed, FCR);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    monitor_on  = 1'b1;
    pending_cut = 1'b0;

    for (int w = 0; w < WORD_COUNT; w++) begin
      int t;
      int n;
      int beats;
      int pad;
      int kind;
      int sent;
      bit cut;
      logic [WD_W-1:0] desc;
      logic [SYN_W-1:0] eras;
      record_t rec;

      // Code and content
      t = 1 + $urandom_range(T_MAX - 1);
      case ($urandom_range(
          3
      ))
        0: n = N_MAX;
        1: n = LANES * t + 1;
        2: n = LANES * (1 + (LANES * t + 1 + $urandom_range(N_MAX - LANES * t - 1)) / LANES);
        default: n = LANES * t + 1 + $urandom_range(N_MAX - LANES * t - 1);
      endcase
      if (n > N_MAX) n = N_MAX;
      beats = (n + LANES - 1) / LANES;
      pad   = LANES * beats - n;
      kind  = $urandom_range(5);
      for (int p = 0; p < n; p++) sym[p] = (kind == 4) ? 0 : $urandom_range(Q);
      if (kind <= 1) make_codeword(n, t);
      if (kind == 1) sym[$urandom_range(n-1)] ^= 1 + $urandom_range(Q - 1);
      cut  = (w != WORD_COUNT - 1) && (w != RESET_WORD - 1) && ($urandom_range(9) == 0);
      sent = cut ? 1 + $urandom_range(beats - 2) : beats;

      desc = '0;
      for (int i = 0; i < WD_W; i++) desc[i] = $urandom_range(1);
      desc[WD_N+:N_W] = n;
      desc[WD_T+:T_W] = t;
      desc[WD_B+:BEAT_W] = beats;
      desc[WD_PAD+:LANE_W] = pad;
      desc[WD_K+:BEAT_W] = sent;
      desc[WD_CUT] = cut;
      for (int i = 0; i < SYN_W; i += 32) eras[i+:32] = $urandom;

      // Expected syndromes
      rec.cut  = cut;
      rec.desc = desc;
      rec.eras = eras;
      rec.syn  = '0;
      for (int j = 0; j < NSYN; j++) begin
        int s;
        s = 0;
        for (int p = 0; p < n; p++) s ^= fmul(sym[p], apow((FCR + j) * (n - 1 - p)));
        rec.syn[j*SYM_W+:SYM_W] = s[SYM_W-1:0];
      end
      rec.zero = 1'b1;
      for (int j = 0; j < 2 * t; j++) if (rec.syn[j*SYM_W+:SYM_W] != 0) rec.zero = 1'b0;
      if (kind == 0 && !rec.zero) begin
        $error("testbench codeword has non-zero syndromes");
        errors++;
      end
      if (!cut && rec.zero) zero_seen++;
      if (cut) cut_seen++;

      // Gap between words, or the next word right behind
      if (w != RESET_WORD && $urandom_range(2) == 0) begin
        repeat (1 + $urandom_range(4)) drive(0, 0, random_data(), 0, '0, '0);
      end

      // Reset in the middle of a word
      if (w == RESET_WORD) begin
        drive(1, 1, random_data(), pending_cut, cut_desc, cut_eras);
        drive(1, 0, random_data(), 0, '0, '0);
        rst_n <= 1'b0;
        in_beat_valid <= 1'b0;
        in_wend_valid <= 1'b0;
        expected.delete();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        pending_cut = 1'b0;
      end

      // Beats
      for (int b = 0; b < sent; b++) begin
        logic [DATA_W-1:0] data;
        bit last;
        data = '0;
        for (int i = 0; i < LANES; i++) begin
          if (b * LANES + i < n) data[i*SYM_W+:SYM_W] = sym[b*LANES+i];
        end
        last = !cut && (b == beats - 1);
        if (b == 0 && pending_cut) begin
          cut_rec.due = cycle + 3;
          expected.push_back(cut_rec);
          drive(1, 1, data, 1, cut_desc, cut_eras);
        end else if (last) begin
          rec.due = cycle + 3;
          expected.push_back(rec);
          drive(1, b == 0, data, 1, desc, eras);
        end else begin
          drive(1, b == 0, data, 0, '0, '0);
        end
        if (!last && b != sent - 1 && $urandom_range(7) == 0) begin
          repeat (1 + $urandom_range(3)) drive(0, 0, random_data(), 0, '0, '0);
        end
      end

      pending_cut = cut;
      if (cut) begin
        cut_rec  = rec;
        cut_desc = desc;
        cut_eras = eras;
      end
    end

    drive(0, 0, '0, 0, '0, '0);
    repeat (6) @(posedge clk);

    if (expected.size() != 0) begin
      $error("%0d records never came", expected.size());
      errors++;
    end
    if (zero_seen == 0 || cut_seen == 0 || checked_syn < WORD_COUNT / 2) begin
      $error("too few cases: %0d zero records, %0d cut words, %0d syndrome checks", zero_seen,
             cut_seen, checked_syn);
      errors++;
    end
    $display("tb_syndrome: %0d records checked, %0d with syndromes, %0d zero, %0d cut, %0d errors",
             checked, checked_syn, zero_seen, cut_seen, errors);
    $display("tb_syndrome: %0d passed, %0d failed", (checked > errors) ? checked - errors : 0,
             errors);
    if (errors != 0) $error("tb_syndrome: FAIL");
    $finish;
  end

endmodule
