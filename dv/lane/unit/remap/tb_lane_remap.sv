// Unit testbench of the lane remap against a cycle model of the framing rules
module tb_lane_remap;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 64;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  localparam int P = AM_PERIOD;
  localparam int PL = PHYS_LANES;
  localparam int LL = LOGICAL_LANES;
  localparam int DL = DATA_LANES;
  localparam int FL = FRAMING_LABEL;
  localparam int H = 16;
  localparam int WRITE_LAG = 3;

  localparam int CLASS_TRAIN = 0;
  localparam int CLASS_IDLE = 1;
  localparam int CLASS_DATA = 2;
  localparam int CLASS_SOC = 3;
  localparam int CLASS_BAD = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PHY_W-1:0] aln_word;
  logic [PL-1:0] aln_err;
  logic [PL*LABEL_W-1:0] aln_label;
  logic [PL-1:0] aln_good_marker;
  logic [PL-1:0] dsk_aligned;
  logic dsk_marker_beat;
  logic dsk_restart;
  logic [DL-1:0] rxs_erase;
  logic fifo_full;
  logic rmp_wr_en;
  logic [FIFO_W-1:0] rmp_wr_data;
  logic rmp_check_beat;
  logic rmp_beat;
  logic [ERASED_W-1:0] rmp_erased;
  logic rmp_undecodable;
  logic rmp_no_framing;
  logic rmp_overflow;
  logic rmp_conflict;
  logic rmp_framing_lost;
  logic rmp_framing_source;
  logic rmp_framing_up;

  always #5 clk = ~clk;

  acf_lane_remap #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .aln_word(aln_word),
      .aln_err(aln_err),
      .aln_label(aln_label),
      .aln_good_marker(aln_good_marker),
      .dsk_aligned(dsk_aligned),
      .dsk_marker_beat(dsk_marker_beat),
      .dsk_restart(dsk_restart),
      .rxs_erase(rxs_erase),
      .fifo_full(fifo_full),
      .rmp_wr_en(rmp_wr_en),
      .rmp_wr_data(rmp_wr_data),
      .rmp_check_beat(rmp_check_beat),
      .rmp_beat(rmp_beat),
      .rmp_erased(rmp_erased),
      .rmp_undecodable(rmp_undecodable),
      .rmp_no_framing(rmp_no_framing),
      .rmp_overflow(rmp_overflow),
      .rmp_conflict(rmp_conflict),
      .rmp_framing_lost(rmp_framing_lost),
      .rmp_framing_source(rmp_framing_source),
      .rmp_framing_up(rmp_framing_up)
  );

  // Results
  int cycle;
  int passed;
  int failed;

  task automatic check(input bit ok, input string what, input int index = -1);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("cycle %0d: %s %0d", cycle, what, index);
    end
  endtask

  // Loop bounds held in variables, so that no loop is unrolled
  int lanes = PL;
  int data_lanes = DL;
  int logical_lanes = LL;

  function automatic int wrap(input int value);
    int r;
    r = value % P;
    return r < 0 ? r + P : r;
  endfunction

  function automatic logic [LANE_W-1:0] symbol_of(input int class_id);
    case (class_id)
      CLASS_TRAIN: return SYM_TRAIN;
      CLASS_IDLE: return SYM_IDLE;
      CLASS_DATA: return SYM_DATA;
      default: return SYM_DATA_SOC;
    endcase
  endfunction

  // Decode by distance, written out against the four symbols
  function automatic int decode(input logic [LANE_W-1:0] word);
    for (int c = CLASS_TRAIN; c <= CLASS_SOC; c++) begin
      if ($countones(word ^ symbol_of(c)) <= SYM_CORRECT) return c;
    end
    return CLASS_BAD;
  endfunction

  // Inputs as driven, by cycle modulo H
  logic [PHY_W-1:0] h_word[H];
  logic [PL-1:0] h_err[H];
  logic [PL*LABEL_W-1:0] h_label[H];
  logic [PL-1:0] h_aligned[H];
  bit h_marker[H];
  bit h_restart[H];
  logic [DL-1:0] h_erase[H];
  int h_owner[H][LL];

  // What was sent in each beat, for the stream checks
  int s_class[H];
  int s_errors[H];
  logic [BEAT_W-1:0] s_data[H];

  function automatic int slot(input int at);
    return ((at % H) + H) % H;
  endfunction

  // The one aligned lane that holds each label, -1 for none and -2 for two
  task automatic record_owners(input int s);
    for (int l = 0; l < logical_lanes; l++) h_owner[s][l] = -1;
    for (int p = 0; p < lanes; p++) begin
      int label = int'(h_label[s][p*LABEL_W+:LABEL_W]);
      if (h_aligned[s][p] && label < LL) h_owner[s][label] = h_owner[s][label] == -1 ? p : -2;
    end
  endtask

  // The lane that held label at cycle at - 2 and is still aligned at at
  function automatic int source(input int label, input int at);
    int found = h_owner[slot(at-2)][label];
    if (found >= 0 && !h_aligned[slot(at)][found]) return -1;
    return found < 0 ? -1 : found;
  endfunction

  // Reference model of the framing rules and the write
  bit m_pending;
  logic [FIFO_W-1:0] m_data;
  int m_erased;
  bit m_open;
  bit m_stop;
  bit m_good_since;
  int m_left;
  bit m_source_before;
  bit e_check;
  bit e_undecodable;
  bit e_no_framing;
  bit e_source;
  bit e_lost;
  bit e_up;
  bit e_beat;
  int e_erased;
  bit e_overflow;
  bit e_conflict;

  task automatic model_reset();
    m_pending = 1'b0;
    m_open = 1'b0;
    m_stop = 1'b0;
    m_good_since = 1'b0;
    m_left = 0;
    m_source_before = 1'b0;
    e_check = 1'b0;
    e_undecodable = 1'b0;
    e_no_framing = 1'b1;
    e_source = 1'b0;
    e_lost = 1'b0;
    e_up = 1'b0;
    e_beat = 1'b0;
    e_erased = 0;
    e_overflow = 1'b0;
    e_conflict = 1'b0;
  endtask

  // Counters the scenarios read
  int n_written;
  int n_undecodable;
  int n_overflow;
  int n_conflict;
  int n_no_framing;
  int n_lost;
  int n_check;

  task automatic model_step();
    int beat;
    bit write;
    bit drop;
    int src[LL];
    bit framing_source;
    bit up;
    bit symbol;
    int class_id;
    bit undecodable;
    bit second;
    bit open_now;
    bit deliver;
    int fsel;
    bit good;
    bit stop_next;
    logic [DL-1:0] erase;
    logic [BEAT_W-1:0] data;
    bit shared_before;

    // Outputs of this cycle
    write = m_pending && !fifo_full;
    check(rmp_wr_en == write, "rmp_wr_en");
    if (write && rmp_wr_en) begin
      check(rmp_wr_data[FIFO_SOC] == m_data[FIFO_SOC], "written SOC");
      check(rmp_wr_data[FIFO_ERASE_LO+:DL] == m_data[FIFO_ERASE_LO+:DL], "written erasures");
      for (int l = 0; l < data_lanes; l++) begin
        if (!m_data[FIFO_ERASE_LO+l])
          check(rmp_wr_data[FIFO_DATA_LO+l*LANE_W+:LANE_W] == m_data[FIFO_DATA_LO+l*LANE_W+:LANE_W],
                "written symbol", l);
      end
    end
    check(rmp_check_beat == e_check, "rmp_check_beat");
    check(rmp_undecodable == e_undecodable, "rmp_undecodable");
    check(rmp_no_framing == e_no_framing, "rmp_no_framing");
    check(rmp_framing_source == e_source, "rmp_framing_source");
    check(rmp_framing_lost == e_lost, "rmp_framing_lost");
    check(rmp_framing_up == e_up, "rmp_framing_up");
    check(rmp_beat == e_beat, "rmp_beat");
    check(int'(rmp_erased) == e_erased, "rmp_erased");
    check(rmp_overflow == e_overflow, "rmp_overflow");
    check(rmp_conflict == e_conflict, "rmp_conflict");
    n_written += rmp_wr_en;
    n_undecodable += rmp_undecodable;
    n_overflow += rmp_overflow;
    n_conflict += rmp_conflict;
    n_no_framing += rmp_no_framing;
    n_lost += rmp_framing_lost;
    n_check += rmp_check_beat;

    // The beat two cycles behind the delay line outputs is decided now
    beat = cycle - 2;
    drop = m_pending && fifo_full;
    for (int l = 0; l < logical_lanes; l++) begin
      src[l] = h_restart[slot(beat)] ? -1 : source(l, beat);
    end
    framing_source = src[FL] >= 0 && !h_restart[slot(beat+1)];
    up = framing_source && !m_stop && !dsk_restart;
    symbol = up && !h_marker[slot(beat)];
    class_id = framing_source ? decode(h_word[slot(beat)][src[FL]*LANE_W+:LANE_W]) : CLASS_TRAIN;
    undecodable = symbol && class_id == CLASS_BAD;
    second = undecodable && m_left > 0;
    open_now = m_open && !drop;
    deliver = symbol && !second && (class_id == CLASS_SOC ||
        (open_now && (class_id == CLASS_DATA || class_id == CLASS_BAD)));
    fsel = source(FL, cycle);
    good = fsel >= 0 && aln_good_marker[fsel];
    // A stop ends when the marker whose check was good passes this stage
    stop_next = !dsk_restart && framing_source &&
        (second || (m_stop && !(h_marker[slot(beat)] && (m_good_since || good))));
    for (int l = 0; l < data_lanes; l++) begin
      erase[l] = src[l] < 0 || h_err[slot(beat)][src[l]] || h_erase[slot(beat+1)][l];
      data[l*LANE_W+:LANE_W] = src[l] < 0 ? 'x : h_word[slot(beat)][src[l]*LANE_W+:LANE_W];
    end
    if (class_id == CLASS_BAD) erase = '1;

    e_beat = write;
    e_erased = write ? m_erased : 0;
    e_overflow = drop;
    e_check = symbol && (class_id == CLASS_TRAIN || class_id == CLASS_IDLE);
    e_undecodable = undecodable;
    e_no_framing = !framing_source;
    e_source = framing_source;
    e_lost = m_source_before && !framing_source;
    e_up = framing_source && !stop_next;
    shared_before = 1'b0;
    for (int l = 0; l < logical_lanes; l++) begin
      if (h_owner[slot(cycle-1)][l] == -2 && h_owner[slot(cycle-2)][l] != -2) shared_before = 1'b1;
    end
    e_conflict = shared_before;

    m_pending = deliver;
    m_data[FIFO_SOC] = class_id == CLASS_SOC || class_id == CLASS_BAD;
    m_data[FIFO_ERASE_LO+:DL] = erase;
    m_data[FIFO_DATA_LO+:BEAT_W] = data;
    m_erased = $countones(erase);
    m_open = up && !second && (open_now || (symbol && class_id == CLASS_SOC));
    m_stop = stop_next;
    m_good_since = (m_good_since || good) && !(h_marker[slot(beat)] && !h_marker[slot(beat+1)]);
    if (dsk_restart) m_left = 0;
    else if (undecodable) m_left = UNDECODABLE_WINDOW;
    else if (!h_marker[slot(beat)] && m_left > 0) m_left--;
    m_source_before = framing_source;
  endtask

  // Far end and lanes
  int lane_label[PL];
  bit lane_on[PL];
  int marker_base;
  bit markers_on;
  int words_left;
  bit training;
  int idle_pct;
  int longest_word;
  int err_weight[4];
  int force_errors;
  int noise_pct;
  bit framing_noise;
  int flag_pct;
  int full_pct;
  int full_burst;
  int full_left;
  int erase_change_pct;
  int erase_bits;
  logic [DL-1:0] erase_reg;
  int restart_left;
  bit restart_request;
  int framing_off_left;
  bit good_markers;

  function automatic logic [LANE_W-1:0] flip(input logic [LANE_W-1:0] word, input int bits);
    logic [LANE_W-1:0] mask = '0;
    while ($countones(mask) < bits) mask[$urandom_range(LANE_W-1, 0)] = 1'b1;
    return word ^ mask;
  endfunction

  function automatic int draw_errors();
    int total = err_weight[0] + err_weight[1] + err_weight[2] + err_weight[3];
    int pick = $urandom_range(total - 1, 0);
    for (int e = 0; e < 4; e++) begin
      if (pick < err_weight[e]) return e;
      pick -= err_weight[e];
    end
    return 0;
  endfunction

  task automatic shuffle_labels();
    for (int p = 0; p < lanes; p++) begin
      lane_label[p] = p;
      lane_on[p] = 1'b1;
    end
    for (int p = PL - 1; p > 0; p--) begin
      int j = $urandom_range(p, 0);
      int t = lane_label[p];
      lane_label[p] = lane_label[j];
      lane_label[j] = t;
    end
  endtask

  function automatic int lane_of(input int label);
    for (int p = 0; p < lanes; p++) if (lane_label[p] == label) return p;
    return -1;
  endfunction

  task automatic drive();
    int s;
    bit marker;
    logic [BEAT_W-1:0] data;
    logic [LANE_W-1:0] fword;
    int class_id;
    int errors;
    s = slot(cycle);
    marker = markers_on && wrap(cycle - marker_base) < MARKER_BEATS;
    data = '0;
    for (int l = 0; l < data_lanes; l++) data[l*LANE_W+:LANE_W] = LANE_W'($urandom);
    class_id = -1;
    errors = 0;
    fword = LANE_W'($urandom);
    if (!marker) begin
      if (training) begin
        class_id = CLASS_TRAIN;
      end else if (words_left > 0) begin
        class_id = CLASS_DATA;
        words_left--;
      end else if ($urandom_range(99, 0) < idle_pct) begin
        class_id = CLASS_IDLE;
      end else begin
        class_id   = CLASS_SOC;
        words_left = $urandom_range(longest_word - 1, 0);
      end
      errors = force_errors >= 0 ? force_errors : draw_errors();
      force_errors = -1;
      fword = flip(symbol_of(class_id), errors);
      if (framing_noise && $urandom_range(99, 0) < noise_pct) begin
        fword  = LANE_W'($urandom);
        errors = -1;
      end
    end
    s_class[s]  = class_id;
    s_errors[s] = errors;
    s_data[s]   = data;

    // Restarts drop every placement with them, as the deskew does
    if (restart_request) begin
      restart_left = $urandom_range(3, 1);
      restart_request = 1'b0;
    end
    dsk_restart = restart_left > 0;
    if (restart_left > 0) restart_left--;

    for (int p = 0; p < lanes; p++) begin
      bit on;
      int label;
      label = lane_label[p];
      on = lane_on[p] && !dsk_restart && !(label == FL && framing_off_left > 0);
      dsk_aligned[p] = on;
      aln_label[p*LABEL_W+:LABEL_W] = on || $urandom_range(1, 0) ? LABEL_W'(label) :
          LABEL_W'($urandom);
      if (label < DL) aln_word[p*LANE_W+:LANE_W] = data[label*LANE_W+:LANE_W];
      else if (label == FL) aln_word[p*LANE_W+:LANE_W] = fword;
      else aln_word[p*LANE_W+:LANE_W] = LANE_W'($urandom);
      aln_err[p] = $urandom_range(999, 0) < flag_pct;
      aln_good_marker[p] = on && good_markers && !(label == FL && framing_noise) &&
          wrap(cycle - marker_base) == P / 2;
    end
    if (framing_off_left > 0) framing_off_left--;
    dsk_marker_beat = marker;

    if ($urandom_range(99, 0) < erase_change_pct) begin
      erase_reg = '0;
      repeat (erase_bits) erase_reg[$urandom_range(DL-1, 0)] = 1'b1;
    end
    rxs_erase = erase_reg;

    if (full_left > 0) begin
      full_left--;
    end else if ($urandom_range(999, 0) < full_pct) begin
      full_left = $urandom_range(full_burst, 1);
    end
    fifo_full = full_left > 0;

    h_word[s] = aln_word;
    h_err[s] = aln_err;
    h_label[s] = aln_label;
    h_aligned[s] = dsk_aligned;
    h_marker[s] = marker;
    h_restart[s] = dsk_restart;
    h_erase[s] = rxs_erase;
    record_owners(s);
  endtask

  // Stream check: from the first DATA_SOC sent after it starts, every data
  // beat sent is written WRITE_LAG cycles later with its symbols, and an
  // undecodable symbol gives a start of word with every symbol erased
  bit stream_on;
  int stream_from;
  int stream_checked;

  task automatic stream_step();
    int beat;
    int s;
    bit expected;
    if (!stream_on) return;
    beat = cycle - WRITE_LAG;
    s = slot(beat);
    if (stream_from < 0) begin
      if (s_class[slot(
              cycle
          )] == CLASS_SOC && s_errors[slot(
              cycle
          )] >= 0 && s_errors[slot(
              cycle
          )] <= SYM_CORRECT)
        stream_from = cycle;
      return;
    end
    if (beat < stream_from) return;
    expected = s_class[s] >= 0 && (s_class[s] == CLASS_DATA || s_class[s] == CLASS_SOC ||
        s_errors[s] > SYM_CORRECT);
    check(rmp_wr_en == expected, "stream: beat written, of cycle", beat);
    check(rmp_undecodable == (s_class[s] >= 0 && s_errors[s] > SYM_CORRECT),
          "stream: undecodable symbol counted");
    stream_checked++;
    if (expected && rmp_wr_en) begin
      if (s_errors[s] > SYM_CORRECT) begin
        check(rmp_wr_data[FIFO_SOC] && rmp_wr_data[FIFO_ERASE_LO+:DL] == '1,
              "stream: undecodable symbol as an erased start of word");
      end else begin
        check(rmp_wr_data[FIFO_SOC] == (s_class[s] == CLASS_SOC), "stream: SOC");
        for (int l = 0; l < data_lanes; l++) begin
          bit erased = h_err[s][lane_of(l)] || h_erase[slot(beat+1)][l];
          check(rmp_wr_data[FIFO_ERASE_LO+l] == erased, "stream: erasure of symbol", l);
          if (!erased)
            check(rmp_wr_data[FIFO_DATA_LO+l*LANE_W+:LANE_W] == s_data[s][l*LANE_W+:LANE_W],
                  "stream: symbol", l);
        end
      end
    end
  endtask

  // One cycle
  bit in_reset;
  bit release_reset;

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    if (release_reset) begin
      rst_n = 1'b1;
      in_reset = 1'b0;
      release_reset = 1'b0;
      model_reset();
    end
    if (in_reset) begin
      int s = slot(cycle);
      drive();
      dsk_restart = 1'b1;
      dsk_aligned = '0;
      dsk_marker_beat = 1'b0;
      h_aligned[s] = '0;
      h_restart[s] = 1'b1;
      h_marker[s] = 1'b0;
      s_class[s] = -1;
      record_owners(s);
      return;
    end
    drive();
    #2;
    model_step();
    stream_step();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic do_reset(input int cycles);
    in_reset = 1'b1;
    #2 rst_n = 1'b0;
    run(cycles);
    release_reset = 1'b1;
  endtask

  // Channel settings
  task automatic quiet_channel();
    training = 1'b0;
    idle_pct = 20;
    longest_word = 6;
    err_weight = '{100, 0, 0, 0};
    force_errors = -1;
    framing_noise = 1'b0;
    noise_pct = 80;
    flag_pct = 0;
    full_pct = 0;
    full_burst = 4;
    erase_change_pct = 0;
    good_markers = 1'b1;
    markers_on = 1'b1;
    for (int p = 0; p < lanes; p++) lane_on[p] = 1'b1;
  endtask

  task automatic start_stream();
    stream_on   = 1'b1;
    stream_from = -1;
  endtask

  task automatic stop_stream();
    run(WRITE_LAG + 1);
    stream_on = 1'b0;
  endtask

  // Clean beats and framing words with up to SYM_CORRECT bit errors
  task automatic scenario_clean();
    quiet_channel();
    run(2 * P);
    erase_bits = $urandom_range(3, 0);
    erase_change_pct = 100;
    step();
    erase_change_pct = 0;
    err_weight = '{40, 30, 30, 0};
    start_stream();
    run(6 * P);
    stop_stream();
  endtask

  // Words in training and idle are never written, and the PRBS check sees
  // them
  task automatic scenario_training();
    int checks;
    int written;
    quiet_channel();
    training = 1'b1;
    run(WRITE_LAG + 1);
    checks  = n_check;
    written = n_written;
    run(2 * P);
    check(n_check - checks > P, "training beats given to the PRBS check");
    check(n_written == written, "training beats not written");
    training = 1'b0;
  endtask

  // Undecodable symbols far apart: each is delivered as an erased start of
  // word and counted, and delivery goes on
  task automatic scenario_decode();
    int undecodable;
    quiet_channel();
    err_weight  = '{40, 20, 20, 0};
    undecodable = n_undecodable;
    start_stream();
    for (int i = 0; i < 12; i++) begin
      run($urandom_range(24, UNDECODABLE_WINDOW + MARKER_BEATS + 2));
      force_errors = 3;
    end
    run(UNDECODABLE_WINDOW + 2);
    stop_stream();
    check(n_undecodable - undecodable >= 10, "undecodable symbols counted");
  endtask

  // Two undecodable symbols at most UNDECODABLE_WINDOW beats apart stop
  // delivery until the framing lane's next good marker, then delivery
  // resumes at a DATA_SOC
  task automatic scenario_stop();
    for (int gap = 1; gap <= UNDECODABLE_WINDOW + 1; gap++) begin
      int stopped;
      int good_at;
      int first_write;
      quiet_channel();
      idle_pct = 10;
      run($urandom_range(P, 8));
      while (wrap(
          cycle - marker_base
      ) < MARKER_BEATS || wrap(
          cycle - marker_base
      ) > P / 2 - UNDECODABLE_WINDOW - 8)
      step();
      force_errors = 3;
      step();
      for (int b = 1; b < gap; b++) step();
      force_errors = 3;
      step();
      stopped = cycle;
      run(WRITE_LAG);
      if (gap <= UNDECODABLE_WINDOW) begin
        check(!rmp_framing_up, "second undecodable symbol stops, beats apart:", gap);
        good_at = -1;
        first_write = -1;
        while (first_write < 0 && cycle < stopped + 3 * P) begin
          step();
          if (aln_good_marker[lane_of(FL)] && good_at < 0) good_at = cycle;
          if (rmp_wr_en) first_write = cycle;
        end
        check(good_at >= 0 && first_write > good_at,
              "stop: nothing written before the good marker");
        check(first_write >= 0 && rmp_wr_data[FIFO_SOC] && s_class[slot(first_write-WRITE_LAG
              )] == CLASS_SOC, "stop: resumes at a DATA_SOC");
      end else begin
        check(rmp_framing_up, "undecodable symbols further apart do not stop");
      end
    end
  endtask

  // The framing lane fails into noise: delivery stops within a few beats and
  // resumes after its first good marker once it recovers
  int longest_run;

  task automatic scenario_noise();
    for (int i = 0; i < 6; i++) begin
      int start;
      int stopped;
      quiet_channel();
      run($urandom_range(2 * P, P));
      framing_noise = 1'b1;
      start = cycle;
      while (rmp_framing_up && cycle < start + P) step();
      stopped = cycle - start - WRITE_LAG;
      check(!rmp_framing_up, "noise on the framing lane stops delivery");
      if (stopped > longest_run) longest_run = stopped;
      run($urandom_range(2 * P, P / 2));
      check(!rmp_framing_up, "noise: stopped while the framing lane has no good marker");
      framing_noise = 1'b0;
      run(2 * P);
      check(rmp_framing_up, "noise: delivery back after a good marker");
    end
  endtask

  // The framing lane loses its source and gets it back in mid-word
  task automatic scenario_framing_lost();
    for (int i = 0; i < 6; i++) begin
      int lost;
      int nothing;
      quiet_channel();
      longest_word = 8;
      run($urandom_range(P, 4));
      lost = n_lost;
      nothing = n_no_framing;
      framing_off_left = $urandom_range(20, 3);
      run(framing_off_left + 8);
      check(n_lost == lost + 1, "framing lane lost once");
      check(n_no_framing > nothing, "cycles without framing counted");
    end
  endtask

  task automatic scenario_restart();
    for (int i = 0; i < 6; i++) begin
      quiet_channel();
      longest_word = 8;
      run($urandom_range(P, 4));
      restart_request = 1'b1;
      run(12);
    end
  endtask

  // Two aligned lanes with one label: that logical lane has no source, and
  // the conflict is reported once
  task automatic scenario_conflict();
    for (int i = 0; i < 4; i++) begin
      int spare;
      int spare_label;
      int label;
      int conflicts;
      quiet_channel();
      run(P);
      spare = lane_of(FIRST_SPARE_LABEL + $urandom_range(SPARE_LANES - 1, 0));
      label = i == 3 ? FL : $urandom_range(DL - 1, 0);
      conflicts = n_conflict;
      spare_label = lane_label[spare];
      lane_label[spare] = label;
      run(2 * P);
      check(n_conflict == conflicts + 1, "conflict reported once");
      if (label == FL) check(!rmp_framing_source, "framing conflict: no framing source");
      lane_label[spare] = spare_label;
      run(P);
      check(rmp_framing_up, "conflict gone: delivery back");
    end
  endtask

  // Erasures from missing sources, PHY flags and the ERASE register
  task automatic scenario_erasures();
    quiet_channel();
    flag_pct = 30;
    erase_bits = 2;
    erase_change_pct = 5;
    for (int i = 0; i < 3; i++) lane_on[lane_of($urandom_range(DL-1, 0))] = 1'b0;
    run(6 * P);
  endtask

  task automatic scenario_full();
    quiet_channel();
    full_pct   = 60;
    full_burst = 6;
    idle_pct   = 5;
    run(8 * P);
    check(n_overflow > 0, "beats dropped on a full FIFO");
  endtask

  task automatic scenario_mixed();
    quiet_channel();
    err_weight = '{90, 4, 4, 2};
    flag_pct = 5;
    full_pct = 10;
    erase_bits = 1;
    erase_change_pct = 2;
    for (int i = 0; i < 40; i++) begin
      case ($urandom_range(
          5, 0
      ))
        0: restart_request = 1'b1;
        1: framing_off_left = $urandom_range(10, 1);
        2: framing_noise = !framing_noise;
        3: lane_on[$urandom_range(PL-1, 0)] = $urandom_range(1, 0);
        4: training = $urandom_range(3, 0) == 0;
        default: ;
      endcase
      run($urandom_range(P, 4));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    shuffle_labels();
    quiet_channel();
    marker_base = $urandom_range(P - 1, 0);
    erase_reg = '0;
    erase_bits = 0;
    restart_left = 0;
    restart_request = 1'b0;
    framing_off_left = 0;
    words_left = 0;
    stream_on = 1'b0;
    longest_run = 0;
    do_reset(4);
    run(P);

    scenario_clean();
    scenario_training();
    scenario_decode();
    scenario_stop();
    scenario_noise();
    scenario_framing_lost();
    scenario_restart();
    scenario_conflict();
    scenario_erasures();
    scenario_full();

    // Reset in mid-word
    quiet_channel();
    longest_word = 8;
    run($urandom_range(P, 4));
    do_reset(3);
    run(2 * P);
    check(n_written > 0, "beats written");

    scenario_mixed();
    scenario_clean();

    $display("tb_lane_remap: %0d cycles, %0d beats written, %0d undecodable, %0d dropped", cycle,
             n_written, n_undecodable, n_overflow);
    $display("tb_lane_remap: %0d stream beats checked, noise stopped delivery within %0d beats",
             stream_checked, longest_run);
    $display("tb_lane_remap: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
