// Solver unit testbench: syndrome records in, locator buffer read as the Chien unit does.
module tb_solver;

  parameter int ERASURE_EN = 1;
  parameter int FCR = 0;

  localparam int SYM_W = 10;
  localparam int LANES = 32;
  localparam int T_MAX = 15;
  localparam int N_MAX = 544;
  localparam int FIELD_POLY = 'h409;
  localparam int MAX_WORDS = 4096;
  localparam int SEQS = 7;
  localparam int RESET_SEQ = 5;
  localparam int RESET_AFTER = 12;
  localparam int RESET_CYCLES = 4;

  `include "acf_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic syn_rec_valid;
  logic [WD_W-1:0] syn_rec_desc;
  logic [NSYN*SYM_W-1:0] syn_rec_eras;
  logic [NSYN*SYM_W-1:0] syn_rec_syn;
  logic chn_lb_rd_en;
  logic [SLOT_W-1:0] chn_lb_rd_slot;
  logic [LB_W-1:0] slv_lb_rd_data;
  logic slv_lb_rd_written;

  acf_solver #(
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
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .syn_rec_eras(syn_rec_eras),
      .syn_rec_syn(syn_rec_syn),
      .chn_lb_rd_en(chn_lb_rd_en),
      .chn_lb_rd_slot(chn_lb_rd_slot),
      .slv_lb_rd_data(slv_lb_rd_data),
      .slv_lb_rd_written(slv_lb_rd_written)
  );

  always #1 clk = ~clk;

  // Words from the vector file
  int words;
  int w_seq[MAX_WORDS];
  int w_t[MAX_WORDS];
  int w_lim[MAX_WORDS];
  int w_f[MAX_WORDS];
  int w_beats[MAX_WORDS];
  int w_gap[MAX_WORDS];
  int w_iter[MAX_WORDS];
  int w_len[MAX_WORDS];
  int w_ok[MAX_WORDS];
  logic [SYM_W-1:0] w_syn[MAX_WORDS][NSYN];
  logic [SYM_W-1:0] w_eras[MAX_WORDS][NSYN];
  logic [SYM_W-1:0] w_lam[MAX_WORDS][NSYN+1];
  logic [SYM_W-1:0] w_omg[MAX_WORDS][NSYN];

  // Schedule
  int w_v[MAX_WORDS];
  int w_rec[MAX_WORDS];
  int w_slot[MAX_WORDS];
  int w_lost[MAX_WORDS];
  int w_load[MAX_WORDS];
  int w_write[MAX_WORDS];
  int reset_start;
  int reset_done;
  int last_cycle;

  function automatic logic [SYM_W-1:0] mul(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] acc = '0;
    logic [SYM_W:0] sh = {1'b0, a};
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) acc ^= sh[SYM_W-1:0];
      sh = sh << 1;
      if (sh[SYM_W]) sh ^= FIELD_POLY[SYM_W:0];
    end
    return acc;
  endfunction

  task automatic load_vectors(input string path);
    int fd;
    int code;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vectors %s", path);
    words = 0;
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h", value);
      if (code != 1) break;
      w_seq[words] = value;
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h", w_t[words], w_lim[words], w_f[words], w_beats[words],
                     w_gap[words], w_iter[words], w_len[words], w_ok[words]);
      for (int j = 0; j < NSYN; j++) code = $fscanf(fd, "%h", w_syn[words][j]);
      for (int j = 0; j < NSYN; j++) code = $fscanf(fd, "%h", w_eras[words][j]);
      for (int j = 0; j <= NSYN; j++) code = $fscanf(fd, "%h", w_lam[words][j]);
      for (int j = 0; j < NSYN; j++) code = $fscanf(fd, "%h", w_omg[words][j]);
      if (code != 1) $fatal(1, "short vector line %0d", words);
      words++;
    end
    $fclose(fd);
  endtask

  // Word timing as the syndrome unit produces it: record at E + 4, V = E - B + 1
  task automatic schedule();
    int v = 8;
    int slot = 0;
    int reset_word = -1;
    for (int i = 0; i < words; i++) begin
      if (w_seq[i] == RESET_SEQ && reset_word < 0) reset_word = i + RESET_AFTER;
    end
    reset_start = -1;
    reset_done = -1;
    for (int i = 0; i < words; i++) begin
      v += w_gap[i];
      if (i == reset_word) begin
        reset_start = w_rec[i-1] + 2;
        reset_done = reset_start + RESET_CYCLES;
        if (v < reset_done) v = reset_done;
        slot = 0;
      end
      w_v[i] = v;
      w_rec[i] = v + w_beats[i] - 1 + SYN_DELAY;
      w_slot[i] = slot;
      w_lost[i] = 0;
      w_load[i] = -1;
      w_write[i] = -1;
      if (w_iter[i] != 0) slot = (slot + 1) % SLOTS;
      v += w_beats[i];
    end
    for (int i = 0; i < words; i++) begin
      if (reset_start >= 0 && i < reset_word && w_v[i] + K_CHIEN >= reset_start) w_lost[i] = 1;
    end
    last_cycle = w_v[words-1] + K_CHIEN + 8;
  endtask

  function automatic logic [WD_W-1:0] descriptor(input int i);
    logic [WD_W-1:0] d = '0;
    d[WD_SEQ+:SEQ_W] = SEQ_W'(i);
    d[WD_VTS+:TS_W] = TS_W'(w_v[i]);
    d[WD_K+:BEAT_W] = BEAT_W'(w_beats[i]);
    d[WD_T+:T_W] = T_W'(w_t[i]);
    d[WD_LIM+:T_W] = T_W'(w_lim[i]);
    d[WD_B+:BEAT_W] = BEAT_W'(w_beats[i]);
    d[WD_F+:F_W] = F_W'(w_f[i]);
    d[WD_ITER] = w_iter[i] != 0;
    d[WD_SLOT+:SLOT_W] = SLOT_W'(w_slot[i]);
    return d;
  endfunction

  // Checks one locator buffer entry against the model and the key equation
  int errors;
  int checked;

  task automatic check_entry(input int i);
    logic [SYM_W-1:0] lam[NSYN+1];
    logic [SYM_W-1:0] omg[NSYN];
    logic [SYM_W-1:0] prod[2*NSYN+1];
    logic [SYM_W-1:0] got[2*NSYN+1];
    logic [SYM_W-1:0] want[2*NSYN+1];
    int pivot = -1;
    int len;
    bit ok;
    bit bad = 0;

    for (int j = 0; j <= NSYN; j++) lam[j] = slv_lb_rd_data[LB_LAM+j*SYM_W+:SYM_W];
    for (int j = 0; j < NSYN; j++) omg[j] = slv_lb_rd_data[LB_OMG+j*SYM_W+:SYM_W];
    len = int'(slv_lb_rd_data[LB_LEN+:L_W]);
    ok = slv_lb_rd_data[LB_OK];

    if (!slv_lb_rd_written) begin
      $error("word %0d (seq %0d): slot %0d not written by V + K_CHIEN", i, w_seq[i], w_slot[i]);
      errors++;
      return;
    end
    if (len != w_len[i] || ok != (w_ok[i] != 0)) begin
      $error("word %0d (seq %0d, t %0d, f %0d): L %0d ok %0d, expected L %0d ok %0d", i, w_seq[i], w_t[i], w_f[i],
             len, ok, w_len[i], w_ok[i]);
      bad = 1;
    end

    // Locator and evaluator are one non-zero multiple of the model's
    for (int j = 0; j <= NSYN; j++) begin
      got[j] = lam[j];
      want[j] = w_lam[i][j];
    end
    for (int j = 0; j < NSYN; j++) begin
      got[NSYN+1+j] = omg[j];
      want[NSYN+1+j] = w_omg[i][j];
    end
    for (int j = 0; j <= 2 * NSYN; j++) if (pivot < 0 && want[j] != 0) pivot = j;
    if (pivot < 0 || got[pivot] == 0) begin
      $error("word %0d: locator is zero or has the wrong pivot", i);
      bad = 1;
    end else begin
      for (int j = 0; j <= 2 * NSYN; j++) begin
        if (mul(got[j], want[pivot]) != mul(want[j], got[pivot])) begin
          $error("word %0d (t %0d, f %0d): coefficient %0d is not a multiple of the model's", i, w_t[i], w_f[i], j);
          bad = 1;
          break;
        end
      end
    end

    // Lambda(x) S(x) = Omega(x) + x^2t H(x), S masked to 2t terms
    for (int j = 0; j <= 2 * NSYN; j++) prod[j] = '0;
    for (int a = 0; a <= NSYN; a++) begin
      for (int b = 0; b < 2 * w_t[i]; b++) prod[a+b] ^= mul(lam[a], w_syn[i][b]);
    end
    for (int j = 0; j < NSYN; j++) begin
      if (prod[2*w_t[i]+j] != omg[j]) begin
        $error("word %0d: H_%0d breaks the key equation", i, j);
        bad = 1;
        break;
      end
    end
    if (bad) errors++;
    checked++;
  endtask

  // Stimulus, Chien reads and checks, on the falling edge
  int cycle = 0;
  int next_word = 0;
  bit replay = $test$plusargs("solver_expect");
  int pending_check = -1;
  int pending_reread = -1;
  int reread_slot = -1;
  int rereads = 0;
  int sweep = -1;

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    load_vectors(path);
    schedule();
    $display("tb_solver: %0d words, reset at cycle %0d", words, reset_start);
    errors = 0;
    checked = 0;
    syn_rec_valid = 1'b0;
    syn_rec_desc = '0;
    syn_rec_eras = '0;
    syn_rec_syn = '0;
    chn_lb_rd_en = 1'b0;
    chn_lb_rd_slot = '0;
  end

  always @(negedge clk) begin
    cycle++;

    if (cycle == 3) rst_n <= 1'b1;
    if (cycle == reset_start) rst_n <= 1'b0;
    if (cycle == reset_done) begin
      rst_n <= 1'b1;
      sweep = 0;
    end

    // Result of last cycle's read
    if (pending_check >= 0) check_entry(pending_check);
    if (sweep > 0 && sweep <= SLOTS && slv_lb_rd_written) begin
      $error("slot %0d reads as written after reset", sweep - 1);
      errors++;
    end
    if (pending_reread >= 0) begin
      if (slv_lb_rd_written) begin
        $error("slot %0d still reads as written after its read", pending_reread);
        errors++;
      end
      rereads++;
    end
    pending_reread = -1;
    reread_slot = pending_check >= 0 ? w_slot[pending_check] : -1;
    pending_check = -1;

    // Syndrome record
    syn_rec_valid <= 1'b0;
    if (next_word < words && w_rec[next_word] == cycle) begin
      syn_rec_valid <= 1'b1;
      syn_rec_desc <= descriptor(next_word);
      for (int j = 0; j < NSYN; j++) begin
        syn_rec_syn[j*SYM_W+:SYM_W] <= w_syn[next_word][j];
        syn_rec_eras[j*SYM_W+:SYM_W] <= w_eras[next_word][j];
      end
      next_word++;
    end

    // Chien read at V + K_CHIEN, or the slot sweep after reset
    chn_lb_rd_en <= 1'b0;
    for (int i = 0; i < words; i++) begin
      if (w_iter[i] != 0 && w_lost[i] == 0 && w_v[i] + K_CHIEN == cycle) begin
        chn_lb_rd_en <= 1'b1;
        chn_lb_rd_slot <= SLOT_W'(w_slot[i]);
        pending_check = i;
      end
    end
    if (reread_slot >= 0 && pending_check < 0 && !(sweep >= 0 && sweep < SLOTS)) begin
      chn_lb_rd_en <= 1'b1;
      chn_lb_rd_slot <= SLOT_W'(reread_slot);
      pending_reread = reread_slot;
    end
    if (sweep >= 0 && sweep < SLOTS) begin
      if (pending_check >= 0) $fatal(1, "slot sweep meets a Chien read");
      chn_lb_rd_en <= 1'b1;
      chn_lb_rd_slot <= SLOT_W'(sweep);
    end
    if (sweep >= 0 && sweep <= SLOTS) sweep++;

    if (cycle == last_cycle) finish_run();
  end

  // Load and write times and queue occupancy, from the engine and write port
  int seq_peak[SEQS];
  int double_finish = 0;
  logic [1:0] loaded;

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded <= '0;
    end else begin
      for (int eng = 0; eng < 2; eng++) begin
        if (loaded[eng]) begin
          automatic int slot = int'(dut.slv_eng_slot_q[eng]);
          for (int i = 0; i < words; i++) begin
            if (w_iter[i] != 0 && w_slot[i] == slot && w_rec[i] < cycle && w_load[i] < 0 && w_lost[i] == 0) begin
              w_load[i] = cycle - 1;
              break;
            end
          end
        end
      end
      loaded <= dut.slv_eng_load;
      if (dut.slv_eng_done == 2'b11 && next_word > 0 && (w_seq[next_word-1] == 3 || replay)) double_finish++;
      if (dut.slv_wr_en_s1) begin
        for (int i = 0; i < words; i++) begin
          if (w_iter[i] != 0 && w_slot[i] == int'(dut.slv_wr_slot_s1) && w_load[i] >= 0 && w_write[i] < 0) begin
            w_write[i] = cycle;
            break;
          end
        end
      end
      if (next_word > 0 && int'(dut.slv_q_count_q) > seq_peak[w_seq[next_word-1]]) begin
        seq_peak[w_seq[next_word-1]] = int'(dut.slv_q_count_q);
      end
    end
  end

  task automatic finish_run();
    int seq_words[SEQS];
    int seq_wait[SEQS];
    int seq_write[SEQS];
    int iterated = 0;
    for (int s = 0; s < SEQS; s++) begin
      seq_words[s] = 0;
      seq_wait[s] = 0;
      seq_write[s] = 0;
    end
    for (int i = 0; i < words; i++) begin
      if (w_iter[i] != 0 && w_lost[i] == 0) begin
        int s = w_seq[i];
        iterated++;
        seq_words[s]++;
        if (w_load[i] < 0 || w_write[i] < 0) begin
          $error("word %0d was never loaded or written", i);
          errors++;
        end else begin
          if (w_load[i] - w_rec[i] > seq_wait[s]) seq_wait[s] = w_load[i] - w_rec[i];
          if (w_write[i] - w_v[i] > seq_write[s]) seq_write[s] = w_write[i] - w_v[i];
        end
      end
    end
    for (int s = 0; s < SEQS; s++) begin
      $display("tb_solver: sequence %0d: %0d words, worst wait %0d, latest write at V + %0d (read at V + %0d), peak queue %0d",
               s, seq_words[s], seq_wait[s], seq_write[s], K_CHIEN, seq_peak[s]);
    end
    if (checked != iterated) begin
      $error("%0d entries checked, %0d iterated words", checked, iterated);
      errors++;
    end
    if (rereads < checked / 2) begin
      $error("only %0d of %0d slots read twice", rereads, checked);
      errors++;
    end
    // A replayed case file is timed word by word by the solver checker
    if (double_finish == 0 && !replay) begin
      $error("no two engines finished in the same cycle");
      errors++;
    end
    $display("tb_solver: %0d repeated reads, %0d double finishes in %s", rereads, double_finish,
             replay ? "the replay" : "sequence 3");
    $display("tb_solver: %0d passed, %0d failed", checked - errors, errors);
    if (errors != 0) $fatal(1, "tb_solver: FAIL, %0d errors in %0d words", errors, checked);
    $finish;
  endtask

endmodule
