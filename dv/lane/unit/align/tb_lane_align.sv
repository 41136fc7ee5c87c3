// Unit testbench of the lane alignment against a model of the lane's lock rules
module tb_lane_align;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
`ifdef TB_LONG_PERIOD
  localparam integer AM_PERIOD = 2048;
`else
  localparam integer AM_PERIOD = 64;
`endif
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  // Timing from the microarchitecture's latency budget: a lane word is in
  // stage 0 two cycles after the PHY word that completes it, and in the output
  // register one cycle after the stage that delay names.
  localparam int STAGE0_LAG = 2;
  localparam int MARK_LAG = STAGE0_LAG + ALN_MARK_LAG;
  localparam int OUT_LAG = STAGE0_LAG + 1;
  // Sightings this close after a restart may or may not count
  localparam int RESTART_GUARD = 6;

  localparam int P = AM_PERIOD;
  localparam int BIT_RING = 8192;
  localparam int CYCLE_RING = 1024;

  localparam int KIND_MARKER = 0;
  localparam int KIND_PRBS = 1;
  localparam int KIND_DATA = 2;
  localparam int KIND_FRAMING = 3;
  localparam int KIND_FILL = 4;

  localparam int TX_NORMAL = 0;
  localparam int TX_NO_LABEL = 1;
  localparam int TX_LABEL_WALK = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANE_W-1:0] phy_word = '0;
  logic phy_err = 1'b0;
  logic restart = 1'b0;
  logic [TOL_W-1:0] sync_tol = SYNC_TOLERANCE_RESET;
  logic [LOSS_W-1:0] loss_markers = LOSS_MARKERS_RESET;
  logic aligned = 1'b0;
  logic [DELAY_W-1:0] delay = '0;
  logic marker_first = 1'b0;
  logic marker_beat = 1'b0;
  logic check_beat = 1'b0;
  logic locked;
  logic [LABEL_W-1:0] label;
  logic [OFFSET_W-1:0] offset;
  logic marker;
  logic good_marker;
  logic bad_marker;
  logic loss;
  logic [LANE_W-1:0] out_word;
  logic out_err;
  logic [PRBS_ERR_W-1:0] prbs_errs;

  always #5 clk = ~clk;

  acf_lane_align #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .phy_word(phy_word),
      .phy_err(phy_err),
      .restart(restart),
      .sync_tol(sync_tol),
      .loss_markers(loss_markers),
      .aligned(aligned),
      .delay(delay),
      .marker_first(marker_first),
      .marker_beat(marker_beat),
      .check_beat(check_beat),
      .locked(locked),
      .label(label),
      .offset(offset),
      .marker(marker),
      .good_marker(good_marker),
      .bad_marker(bad_marker),
      .loss(loss),
      .out_word(out_word),
      .out_err(out_err),
      .prbs_errs(prbs_errs)
  );

  // Random numbers
  // Random source
  `include "acf_lane_unit_rng.svh"

  // Line code, written from the specification
  function automatic logic [LABEL_WORD_W-1:0] label_word(int value);
    logic [5:0] lab;
    logic parity;
    lab = 6'(value);
    parity = ^lab;
    return {~parity, parity, lab, ~lab, lab};
  endfunction

  function automatic bit label_valid(logic [LABEL_WORD_W-1:0] word);
    return word == label_word(int'(word[5:0])) && int'(word[5:0]) < PHYS_LANES;
  endfunction

  function automatic logic [PRBS_W-1:0] prbs_seed(int value);
    return {1'b1, 6'(value), PRBS_SEED_LOW};
  endfunction

  // Ten steps of x^23 + x^18 + 1, first bit made into bit 0
  function automatic logic [LANE_W-1:0] prbs_next(inout logic [PRBS_W-1:0] state);
    logic [LANE_W-1:0] word;
    logic made;
    for (int i = 0; i < LANE_W; i++) begin
      made = state[22] ^ state[17];
      state = {state[21:0], made};
      word[i] = made;
    end
    return word;
  endfunction

  function automatic int ones(logic [31:0] bits);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) count += int'(bits[i]);
    return count;
  endfunction

  // Bookkeeping and counters
  int errors;
  int checks;
  int cyc;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cyc, what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Transmitter: one word per cycle, markers every P words
  int tx_beat;
  int tx_label;
  int tx_label_next;
  int tx_mode;
  int tx_walk;
  logic [LABEL_WORD_W-1:0] tx_bad_word;
  logic [LANE_W-1:0] tx_flip_pending;
  logic [PRBS_W-1:0] tx_prbs;
  int data_pct;
  int sync_errors_next;
  int label_errors_next;
  longint tx_marker_cycle;
  logic [LANE_W-1:0] tx_sent[CYCLE_RING];
  int tx_kind[CYCLE_RING];
  int tx_beat_of[CYCLE_RING];
  int tx_label_of[CYCLE_RING];
  logic [LANE_W-1:0] tx_flip[CYCLE_RING];
  bit force_bit[longint];
  bit force_data[int];

  // Channel: a queue of bits; its length is the skew in UI
  bit ch_bit[$];
  bit ch_flip[$];
  longint ch_src[$];
  int skew_target;
  int last_skew_change;
  int ber_per_million;
  int flag_pct;

  // Receive side record, by bit and by cycle
  bit rx_bit[BIT_RING];
  bit rx_flipped[BIT_RING];
  longint rx_src[BIT_RING];
  bit rx_flag[CYCLE_RING];

  // Sightings seen in the received stream, by marker pulse time
  int ev_time[$];
  int ev_offset[$];
  int ev_label[$];

  // Inputs as driven, by cycle
  bit in_restart[CYCLE_RING];
  int in_delay[CYCLE_RING];
  bit in_first[CYCLE_RING];
  bit in_beat[CYCLE_RING];
  bit in_check[CYCLE_RING];
  bit in_aligned[CYCLE_RING];
  int diff_at[CYCLE_RING];
  int out_kind[CYCLE_RING];
  bit out_clean[CYCLE_RING];

  // Requests from the test sequence
  bit req_restart;
  int req_restart_hold;
  int delay_value;
  bit aligned_enable;
  int check_pct;

  // Lane model
  bit m_locked;
  bit m_cand;
  int m_cand_time;
  int m_cand_offset;
  int m_cand_label;
  int m_label;
  int m_offset;
  bit m_offset_known;
  int m_next;
  int m_bad_run;
  int m_lock_time;
  int m_loss_time;
  int m_uncertain_from;
  int m_certain_from;
  bit m_alt;
  int m_alt_time;
  int m_alt_offset;
  int m_alt_label;
  bit m_seeded;
  logic [PRBS_W-1:0] m_prbs;

  // Lock time bound after the last restart
  int bound_restart;
  int bound_periods;
  bit bound_open;

  // Coverage of required cases
  int cov_lock_offset[LANE_W];
  int cov_flag_offset[LANE_W];
  int cov_flag_early[LANE_W];
  int cov_flag_late[LANE_W];
  int cov_lock_spare;
  int cov_lock_framing;
  int cov_loss_run;
  int cov_loss_other;
  int cov_loss_restart;
  int cov_good;
  int cov_bad;
  int cov_tol_good_at_limit;
  int cov_tol_bad_over;
  int cov_marker_words;
  int cov_prbs_beats;
  int cov_prbs_nonzero;
  int cov_restart_wins;
  int cov_no_lock_runs;
  int cov_delayed_lock;
  longint sum_prbs_dut;
  longint sum_prbs_model;
  longint sum_injected;

  function automatic int bit_index(longint position);
    return int'(position % BIT_RING);
  endfunction

  function automatic int slot(int cycle);
    return ((cycle % CYCLE_RING) + CYCLE_RING) % CYCLE_RING;
  endfunction

  // First received bit of the lane word completed in cycle c at offset o
  function automatic longint word_start(int c, int o);
    return longint'(c) * LANE_W + o - ((o != 0) ? LANE_W : 0);
  endfunction

  function automatic logic [31:0] rx_bits(longint start, int count);
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < count; i++) value[i] = rx_bit[bit_index(start+i)];
    return value;
  endfunction

  function automatic int rx_flips(longint start, int count);
    int total;
    total = 0;
    for (int i = 0; i < count; i++) total += int'(rx_flipped[bit_index(start+i)]);
    return total;
  endfunction

  // Transmit word of cycle n
  function automatic logic [LANE_W-1:0] tx_word(int n);
    logic [LANE_W-1:0] word;
    logic [LANE_W-1:0] stream;
    logic [LABEL_WORD_W-1:0] lword;
    int kind;
    int idx;
    idx = slot(n);
    tx_flip[idx] = tx_flip_pending;
    tx_flip_pending = '0;
    if (tx_beat == 0) begin
      if (tx_mode == TX_LABEL_WALK) begin
        tx_walk  = (tx_walk + 1 + rnd(PHYS_LANES - 1)) % PHYS_LANES;
        tx_label = tx_walk;
      end else begin
        tx_label = tx_label_next;
      end
      tx_prbs = prbs_seed(tx_label);
      tx_marker_cycle = n;
    end
    if (tx_beat < MARKER_BEATS) begin
      kind  = KIND_MARKER;
      lword = label_word(tx_label);
      if (tx_mode == TX_NO_LABEL) lword = tx_bad_word;
      case (tx_beat)
        0: word = SYNC_WORD[9:0];
        1: word = SYNC_WORD[19:10];
        2: word = lword[9:0];
        default: word = lword[19:10];
      endcase
      if (tx_beat == 0 && sync_errors_next > 0) begin
        logic [SYNC_W-1:0] mask;
        mask = '0;
        while (ones(32'(mask)) < sync_errors_next) mask[rnd(SYNC_W)] = 1'b1;
        tx_flip[idx] = mask[9:0];
        tx_flip_pending = mask[19:10];
        sync_errors_next = 0;
      end
      if (tx_beat == 2 && label_errors_next > 0) begin
        logic [LABEL_WORD_W-1:0] mask;
        mask = '0;
        while (ones(32'(mask)) < label_errors_next) mask[rnd(LABEL_WORD_W)] = 1'b1;
        tx_flip[idx] = mask[9:0];
        tx_flip_pending = mask[19:10];
        label_errors_next = 0;
      end
    end else begin
      stream = prbs_next(tx_prbs);
      if (tx_label == FRAMING_LABEL) begin
        kind = KIND_FRAMING;
        case (rnd32() % 4)
          0: word = SYM_TRAIN;
          1: word = SYM_IDLE;
          2: word = SYM_DATA;
          default: word = SYM_DATA_SOC;
        endcase
      end else if (tx_label < DATA_LANES && rnd(100) < data_pct) begin
        kind = KIND_DATA;
        word = 10'(rnd32());
      end else begin
        kind = KIND_PRBS;
        word = stream;
      end
    end
    if (force_data.exists(n)) begin
      kind = KIND_DATA;
      force_data.delete(n);
    end
    for (int i = 0; i < LANE_W; i++) begin
      longint position = longint'(n) * LANE_W + i;
      if (force_bit.exists(position)) begin
        word[i] = force_bit[position];
        force_bit.delete(position);
      end
    end
    tx_sent[idx] = word;
    tx_kind[idx] = kind;
    tx_beat_of[idx] = tx_beat;
    tx_label_of[idx] = tx_label;
    tx_beat = (tx_beat + 1) % P;
    return word;
  endfunction

  // One cycle of the channel: ten bits in, ten bits out as PHY word m
  task automatic channel_step(int n, int m, output logic [LANE_W-1:0] word, output bit flag);
    logic [LANE_W-1:0] sent;
    sent = tx_word(n);
    if (ch_bit.size() != skew_target) last_skew_change = m;
    while (ch_bit.size() < skew_target) begin
      ch_bit.push_back(1'(rnd(2)));
      ch_flip.push_back(1'b0);
      ch_src.push_back(-1);
    end
    while (ch_bit.size() > skew_target) begin
      void'(ch_bit.pop_front());
      void'(ch_flip.pop_front());
      void'(ch_src.pop_front());
    end
    for (int i = 0; i < LANE_W; i++) begin
      ch_bit.push_back(sent[i]);
      ch_flip.push_back(tx_flip[slot(n)][i]);
      ch_src.push_back(longint'(n) * LANE_W + i);
    end
    for (int i = 0; i < LANE_W; i++) begin
      bit value;
      bit flipped;
      longint source;
      int at;
      value   = ch_bit.pop_front();
      flipped = ch_flip.pop_front();
      source  = ch_src.pop_front();
      if (ber_per_million > 0 && rnd(1000000) < ber_per_million) flipped = !flipped;
      at = bit_index(longint'(m) * LANE_W + i);
      rx_bit[at] = value ^ flipped;
      rx_flipped[at] = flipped;
      rx_src[at] = source;
      word[i] = value ^ flipped;
    end
    flag = rnd(100) < flag_pct;
    rx_flag[slot(m)] = flag;

    // Sightings whose label word ends in this PHY word
    for (int i = 0; i < LANE_W; i++) begin
      longint start;
      logic [SYNC_W-1:0] sync;
      logic [LABEL_WORD_W-1:0] lword;
      start = longint'(m) * LANE_W + i - (SYNC_W + LABEL_WORD_W - 1);
      if (start < 0) continue;
      sync  = SYNC_W'(rx_bits(start, SYNC_W));
      lword = LABEL_WORD_W'(rx_bits(start + SYNC_W, LABEL_WORD_W));
      if (sync == SYNC_WORD && label_valid(lword)) begin
        ev_time.push_back(int'((start + LANE_W - 1) / LANE_W) + MARK_LAG);
        ev_offset.push_back(int'(start % LANE_W));
        ev_label.push_back(int'(lword[5:0]));
      end
    end
  endtask

  // Model of the lane for cycle t, whose outputs the design shows now
  bit x_marker;
  bit x_good;
  bit x_bad;
  bit x_loss;

  task automatic model_lock(int t, int o, int lab);
    int elapsed;
    m_locked = 1'b1;
    m_cand = 1'b0;
    m_alt = 1'b0;
    m_label = lab;
    m_offset = o;
    m_offset_known = 1'b1;
    m_next = t + P;
    m_bad_run = 0;
    m_lock_time = t;
    x_marker = 1'b1;
    x_good = 1'b1;
    // Every lock of the lane is on a marker of the transmitted label and at the
    // channel's bit offset, unless the test sends no label.
    if (tx_mode == TX_NORMAL) begin
      check(lab == tx_label, $sformatf("locked on label %0d, lane sends %0d", lab, tx_label));
      if (last_skew_change + 2 * P < t) begin
        check(o == skew_target % LANE_W, $sformatf(
              "locked at offset %0d, channel skew %0d UI", o, skew_target));
      end
    end else begin
      fail("locked on a lane that sends no valid marker");
    end
    cov_lock_offset[o]++;
    if (lab >= FIRST_SPARE_LABEL) cov_lock_spare++;
    if (lab == FRAMING_LABEL) cov_lock_framing++;
    if (bound_open) begin
      elapsed = t - bound_restart;
      check(elapsed <= bound_periods * P + RESTART_GUARD && elapsed > P, $sformatf(
            "lock %0d cycles after the restart (%0d periods allowed)", elapsed, bound_periods));
      bound_open = 1'b0;
    end
  endtask

  task automatic model_step(int t);
    bit event_now;
    int e_offset;
    int e_label;
    e_offset = 0;
    e_label = 0;
    x_marker = 1'b0;
    x_good = 1'b0;
    x_bad = 1'b0;
    x_loss = 1'b0;

    event_now = 1'b0;
    while (ev_time.size() > 0 && ev_time[0] <= t) begin
      if (ev_time[0] == t) begin
        event_now = 1'b1;
        e_offset  = ev_offset[0];
        e_label   = ev_label[0];
      end
      void'(ev_time.pop_front());
      void'(ev_offset.pop_front());
      void'(ev_label.pop_front());
    end

    if (in_restart[slot(t-1)] || !rst_n) begin
      if (m_locked) begin
        x_loss = 1'b1;
        cov_loss_restart++;
      end
      m_locked = 1'b0;
      m_cand = 1'b0;
      m_alt = 1'b0;
      m_uncertain_from = t;
      m_certain_from = t - 1 + RESTART_GUARD;
    end else if (m_locked) begin
      if (t == m_next) begin
        longint start;
        int distance;
        logic [LABEL_WORD_W-1:0] lword;
        bit sync_ok;
        bit passes;
        bit same;
        int limit;
        start = word_start(t - MARK_LAG, m_offset);
        distance = ones(rx_bits(start, SYNC_W) ^ 32'(SYNC_WORD));
        lword = LABEL_WORD_W'(rx_bits(start + SYNC_W, LABEL_WORD_W));
        sync_ok = distance <= int'(sync_tol);
        passes = label_valid(lword);
        same = passes && int'(lword[5:0]) == m_label;
        limit = (loss_markers == 0) ? 1 : int'(loss_markers);
        x_marker = 1'b1;
        x_good = sync_ok && same;
        x_bad = !sync_ok || !passes;
        if (x_good && distance == int'(sync_tol) && distance > 0) cov_tol_good_at_limit++;
        if (!sync_ok && distance == int'(sync_tol) + 1) cov_tol_bad_over++;
        if (x_good) cov_good++;
        if (x_bad) cov_bad++;
        if ((sync_ok && passes && !same) || (x_bad && m_bad_run + 1 >= limit)) begin
          x_loss = 1'b1;
          m_locked = 1'b0;
          m_loss_time = t;
          m_certain_from = t + 1;
          m_uncertain_from = t + 1;
          if (x_bad) cov_loss_run++;
          else cov_loss_other++;
        end else begin
          m_bad_run = x_good ? 0 : m_bad_run + 1;
          m_next = t + P;
        end
      end
    end else begin
      bit certain;
      bit alt_match;
      certain = event_now && t >= m_certain_from;
      alt_match = event_now && m_alt && t == m_alt_time + P && e_offset == m_alt_offset &&
          e_label == m_alt_label;
      if (event_now && !certain && t >= m_uncertain_from) begin
        m_alt = 1'b1;
        m_alt_time = t;
        m_alt_offset = e_offset;
        m_alt_label = e_label;
      end
      if (m_cand && t == m_cand_time + P) begin
        if (certain && e_offset == m_cand_offset && e_label == m_cand_label) begin
          model_lock(t, e_offset, e_label);
        end else begin
          m_cand = 1'b0;
        end
      end
      // A sighting just after a restart may have been taken as the candidate;
      // the design shows which by locking one period later or not
      if (!m_locked && alt_match && locked) model_lock(t, e_offset, e_label);
      if (!m_locked && !m_cand && certain) begin
        m_cand = 1'b1;
        m_cand_time = t;
        m_cand_offset = e_offset;
        m_cand_label = e_label;
      end
      if (m_alt && t > m_alt_time + P) m_alt = 1'b0;
    end
  endtask

  // Expected delay line output in cycle t
  function automatic longint out_start(int t);
    return word_start(t - OUT_LAG - in_delay[slot(t-1)], m_offset);
  endfunction

  task automatic check_outputs(int t);
    longint start;
    logic [LANE_W-1:0] want_word;
    bit want_err;
    longint source;
    int kind;
    bit clean;
    int want_errs;
    int here;
    int earlier;
    int flips;
    want_word = '0;
    start = 0;
    here = slot(t);
    earlier = slot(t - RMP_CHECK_LAG);

    check(locked === m_locked, $sformatf("locked %b, model %b", locked, m_locked));
    check(marker === x_marker, $sformatf("marker %b, model %b", marker, x_marker));
    check(good_marker === x_good, $sformatf("good_marker %b, model %b", good_marker, x_good));
    check(bad_marker === x_bad, $sformatf("bad_marker %b, model %b", bad_marker, x_bad));
    check(loss === x_loss, $sformatf("loss %b, model %b", loss, x_loss));
    if (m_locked) begin
      check(label === 6'(m_label), $sformatf("label %0d, model %0d", label, m_label));
      check(offset === 4'(m_offset), $sformatf("offset %0d, model %0d", offset, m_offset));
    end

    // Delay line output and the beat it carries
    kind  = KIND_FILL;
    clean = 1'b0;
    if (m_offset_known) begin
      start = out_start(t);
      want_word = LANE_W'(rx_bits(start, LANE_W));
      want_err = rx_flag[slot(int'(start/LANE_W))] || rx_flag[slot(int'((start+LANE_W-1)/LANE_W))];
      source = rx_src[bit_index(start)];
      if (source >= 0 && source % LANE_W == 0) begin
        kind = tx_kind[slot(int'(source/LANE_W))];
        // A slip of whole words keeps the offset but moves the marker, so
        // only words since a lock after the last slip follow the schedule
        clean = kind == KIND_PRBS && tx_label_of[slot(int'(source/LANE_W))] == m_label &&
            m_lock_time > last_skew_change;
      end
      if (m_locked) begin
        check(out_word === want_word && out_err === want_err, $sformatf(
              "out %03x/%b, expected %03x/%b", out_word, out_err, want_word, want_err));
        if (want_err) begin
          bit early;
          bit late;
          early = rx_flag[slot(int'(start/LANE_W))];
          late  = rx_flag[slot(int'((start+LANE_W-1)/LANE_W))];
          cov_flag_offset[m_offset]++;
          if (early && !late && m_offset != 0) cov_flag_early[m_offset]++;
          if (late && !early && m_offset != 0) cov_flag_late[m_offset]++;
        end
        // Marker beats come out where the deskew expects them
        if ((in_first[slot(t)] || in_beat[slot(t)]) && m_lock_time > last_skew_change) begin
          int beat;
          beat = (source >= 0) ? tx_beat_of[slot(int'(source/LANE_W))] : -1;
          check(kind == KIND_MARKER && source % LANE_W == 0 && (!in_first[here] || beat == 0),
                $sformatf("marker flags in cycle %0d, output holds beat %0d", t, beat));
          cov_marker_words++;
        end
      end
    end
    out_kind[slot(t)]  = kind;
    out_clean[slot(t)] = clean;

    // Reference PRBS at the output register
    diff_at[slot(t)]   = 0;
    begin
      logic [PRBS_W-1:0] next_state;
      logic [LANE_W-1:0] expected;
      next_state = m_prbs;
      expected   = prbs_next(next_state);
      if (!in_beat[slot(t)] && m_seeded) begin
        diff_at[slot(t)] = ones(32'(want_word ^ expected));
        if (clean) begin
          flips = rx_flips(start, LANE_W);
          check(diff_at[here] == flips, $sformatf(
                "reference PRBS differs in %0d bits, channel flipped %0d", diff_at[here], flips));
        end
      end
      m_seeded = m_locked && (in_first[slot(t)] || m_seeded);
      if (in_first[slot(t)]) m_prbs = prbs_seed(m_label);
      else if (!in_beat[slot(t)]) m_prbs = next_state;
    end

    want_errs = 0;
    if (in_aligned[here] && m_label != FRAMING_LABEL &&
        (in_check[here] || m_label >= FIRST_SPARE_LABEL)) begin
      want_errs = diff_at[earlier];
      if (out_clean[earlier]) begin
        cov_prbs_beats++;
        sum_injected += want_errs;
      end
    end
    check(prbs_errs === PRBS_ERR_W'(want_errs), $sformatf(
          "prbs_errs %0d, expected %0d", prbs_errs, want_errs));
    if (want_errs > 0) cov_prbs_nonzero++;
    sum_prbs_dut += prbs_errs;
    sum_prbs_model += want_errs;
  endtask

  // Inputs of cycle t
  task automatic drive_inputs(int t);
    int idx;
    int kind;
    idx = slot(t);
    in_restart[idx] = req_restart || req_restart_hold > 0;
    if (req_restart_hold > 0) req_restart_hold--;
    req_restart = 1'b0;
    in_delay[idx] = delay_value;
    // The deskew marks beat 0 in the output register, one period apart
    in_first[idx] = m_locked &&
        (((t - m_next + ALN_MARK_LAG - in_delay[slot(t-1)] - 1) % P) + P) % P == 0;
    in_beat[idx] = in_first[idx] || in_first[slot(t-1)] || in_first[slot(t-2)] ||
        in_first[slot(t-3)];
    in_aligned[idx] = m_locked && aligned_enable;
    kind = out_kind[slot(t-RMP_CHECK_LAG)];
    if (m_label < DATA_LANES) in_check[idx] = kind == KIND_PRBS && rnd(100) < check_pct;
    else in_check[idx] = rnd(100) < check_pct;
    restart <= in_restart[idx];
    delay <= DELAY_W'(in_delay[idx]);
    marker_first <= in_first[idx];
    marker_beat <= in_beat[idx];
    aligned <= in_aligned[idx];
    check_beat <= in_check[idx];
  endtask

  always @(posedge clk) begin
    logic [LANE_W-1:0] word;
    bit flag;
    if (cyc > 0) begin
      model_step(cyc - 1);
      if (rst_n) check_outputs(cyc - 1);
    end
    drive_inputs(cyc);
    channel_step(cyc, cyc, word, flag);
    phy_word <= word;
    phy_err  <= flag;
    cyc++;
  end

  // Test sequence helpers; knobs change at the falling edge
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic restart_lane(int hold, int periods);
    req_restart = 1'b1;
    req_restart_hold = hold;
    @(negedge clk);
    while (req_restart || req_restart_hold > 0) @(negedge clk);
    bound_restart = cyc - 1;
    // The model sees the restart one cycle after the design
    repeat (2) @(negedge clk);
    bound_periods = periods;
    bound_open = 1'b1;
  endtask

  task automatic wait_lock(int limit);
    int waited;
    waited = 0;
    while (!m_locked && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(m_locked, $sformatf("no lock within %0d cycles", limit));
  endtask

  // Wait until the transmitter is this many words past its last marker
  task automatic wait_tx_beat(int beat);
    @(negedge clk);
    while (tx_beat != beat) @(negedge clk);
  endtask

  // Lock from a restart at a random phase, then run a few periods. The
  // delay changes only while the lane is unlocked, as with the deskew.
  task automatic lock_episode(int lab, int skew, int run_periods);
    tx_label_next = lab;
    skew_target   = skew;
    wait_tx_beat(MARKER_BEATS + 2);
    cycles(rnd(P));
    restart_lane(0, 2);
    delay_value = rnd(DELAY_STAGES);
    wait_lock(2 * P + RESTART_GUARD + 2);
    cycles(run_periods * P);
  endtask

  // Thresholds change half a period away from the markers
  task automatic set_thresholds(int tol, int markers);
    wait_tx_beat(P / 2);
    sync_tol = TOL_W'(tol);
    loss_markers = LOSS_W'(markers);
  endtask

  // Sync errors at, just over and under the tolerance
  task automatic tolerance_episode();
    int pattern[6] = '{0, 1, -1, 0, 1, -5};
    wait_lock(3 * P);
    set_thresholds(1 + rnd(7), 7);
    for (int k = 0; k < 6; k++) begin
      wait_tx_beat(MARKER_BEATS + 2);
      sync_errors_next = int'(sync_tol) + pattern[k];
      if (sync_errors_next < 0) sync_errors_next = 0;
    end
    cycles(2 * P);
    if (!m_locked) wait_lock(3 * P);
    set_thresholds(int'(SYNC_TOLERANCE_RESET), int'(LOSS_MARKERS_RESET));
  endtask

  // LOSS_MARKERS bad markers in a row, with a good one first breaking a run
  task automatic loss_run_episode();
    int limit;
    int waited;
    wait_lock(3 * P);
    set_thresholds(int'(sync_tol), rnd(8));
    limit = (loss_markers == 0) ? 1 : int'(loss_markers);
    if (limit > 1) begin
      for (int k = 0; k < limit - 1; k++) begin
        wait_tx_beat(MARKER_BEATS + 2);
        if (rnd(2) == 0) sync_errors_next = int'(sync_tol) + 1 + rnd(4);
        else label_errors_next = 1 + rnd(4);
      end
      wait_tx_beat(MARKER_BEATS + 2);
    end
    waited = 0;
    for (int k = 0; k < limit; k++) begin
      wait_tx_beat(MARKER_BEATS + 2);
      if (rnd(2) == 0) sync_errors_next = int'(sync_tol) + 1 + rnd(4);
      else label_errors_next = 1 + rnd(4);
    end
    // The last of these reaches the design a few cycles after the transmitter
    while (m_locked && waited < 3 * P) begin
      @(negedge clk);
      waited++;
    end
    check(!m_locked && m_loss_time > cyc - 3 * P, "no loss after LOSS_MARKERS bad markers");
    set_thresholds(int'(sync_tol), int'(LOSS_MARKERS_RESET));
  endtask

  task automatic other_label_episode();
    int other;
    wait_lock(3 * P);
    other = (tx_label + 1 + rnd(PHYS_LANES - 1)) % PHYS_LANES;
    tx_label_next = other;
    wait_tx_beat(MARKER_BEATS + 2);
    cycles(P / 2);
    check(!m_locked, "still locked after a marker with another label");
    bound_restart = m_loss_time;
    bound_periods = 2;
    bound_open = 1'b1;
    wait_lock(2 * P + RESTART_GUARD);
    cycles(P);
  endtask

  // A lane that repeats the sync word every period without a usable label:
  // the same bad label word each time, as a copy of the sync word in a
  // reseeded PRBS would be, or a valid label that changes every period
  task automatic no_label_episode(int mode, int variant);
    if (variant == 0) tx_bad_word = label_word(PHYS_LANES + rnd(64 - PHYS_LANES));
    else tx_bad_word = label_word(tx_label) ^ (20'd1 << (LABEL_W + rnd(LABEL_WORD_W - LABEL_W)));
    tx_mode = mode;
    tx_walk = tx_label;
    wait_tx_beat(MARKER_BEATS + 2);
    cycles(rnd(P));
    restart_lane(0, 2);
    bound_open = 1'b0;
    cycles(5 * P);
    check(!m_locked && !locked, "locked on a lane without a valid label");
    cov_no_lock_runs++;
    tx_mode = TX_NORMAL;
    tx_label_next = tx_label;
    wait_tx_beat(MARKER_BEATS + 2);
    restart_lane(0, 2);
    wait_lock(2 * P + RESTART_GUARD + 2);
  endtask

  // A sync word and a valid label in the data before the first true marker
  task automatic false_sighting_episode();
    int lab;
    int shift;
    longint base;
    logic [SYNC_W+LABEL_WORD_W-1:0] pattern;
    int restart_at;
    lab = rnd(PHYS_LANES);
    shift = rnd(LANE_W);
    pattern = {label_word(lab), SYNC_WORD};
    wait_tx_beat(MARKER_BEATS + 8);
    restart_lane(0, 3);
    restart_at = bound_restart;
    base = longint'(tx_marker_cycle + 24) * LANE_W + shift;
    for (int i = 0; i < SYNC_W + LABEL_WORD_W; i++) force_bit[base+i] = pattern[i];
    for (int n = 0; n < 6; n++) force_data[int'(tx_marker_cycle)+24+n] = 1'b1;
    wait_lock(3 * P + RESTART_GUARD + 2);
    // The first true marker after the restart reaches the design within a
    // period of it, so the lock comes one period late
    check(m_lock_time > restart_at + 2 * P, $sformatf(
          "lock %0d cycles after the restart despite a false sighting", m_lock_time - restart_at));
    if (m_lock_time > restart_at + 2 * P) cov_delayed_lock++;
    cycles(P);
  endtask

  // A restart in the cycle that decides the lock wins over it
  task automatic restart_wins_episode();
    int lock_at;
    int tries;
    // Retry when a sighting just after the restart leaves no candidate in
    // the model
    tries = 0;
    do begin
      cycles(1 + rnd(P));
      restart_lane(0, 2);
      while (!m_cand && !m_locked && cyc < bound_restart + 2 * P) @(negedge clk);
      tries++;
    end while (!m_cand && tries < 8);
    check(m_cand, "no candidate after a restart");
    lock_at = m_cand_time + P;
    while (cyc < lock_at - 1) @(negedge clk);
    req_restart = 1'b1;
    @(negedge clk);
    while (cyc <= lock_at) @(negedge clk);
    check(!locked && !m_locked, "locked despite a restart in the deciding cycle");
    cov_restart_wins++;
    bound_restart = lock_at - 1;
    bound_periods = 2;
    bound_open = 1'b1;
    wait_lock(2 * P + RESTART_GUARD + 2);
  endtask

  task automatic error_rate_episode(int per_million, int periods);
    ber_per_million = per_million;
    cycles(periods * P);
    ber_per_million = 0;
    if (!m_locked) wait_lock(3 * P);
  endtask

  // A slip of the lane by a few UI: the lane is lost after LOSS_MARKERS bad
  // markers, within LOSS_MARKERS + 1 periods, and found again at the new offset
  task automatic slip_episode();
    int skew;
    int limit;
    int slip_at;
    wait_lock(3 * P);
    limit = (loss_markers == 0) ? 1 : int'(loss_markers);
    skew  = skew_target + 1 + rnd(LANE_W - 1);
    if (skew > 4 * LANE_W + LANE_W - 1) skew -= 3 * LANE_W;
    skew_target = skew;
    slip_at = cyc;
    while (m_locked && cyc < slip_at + (limit + 2) * P) @(negedge clk);
    check(!m_locked && m_loss_time - slip_at <= (limit + 1) * P, $sformatf(
          "slipped lane lost after %0d cycles, LOSS_MARKERS %0d", m_loss_time - slip_at, limit));
    bound_restart = m_loss_time;
    bound_periods = 2;
    bound_open = 1'b1;
    wait_lock(2 * P + RESTART_GUARD + 2);
    check(m_offset == skew % LANE_W, "relocked away from the new offset after a slip");
    cycles(P);
  endtask

  initial begin
    int seed;
    int order[LANE_W];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h5eed_a11e ^ (seed * 32'h0101_0101 + 1);
    errors = 0;
    checks = 0;
    cyc = 0;
    tx_beat = rnd(P);
    tx_label = rnd(PHYS_LANES);
    tx_label_next = tx_label;
    tx_mode = TX_NORMAL;
    tx_walk = 0;
    tx_bad_word = '0;
    tx_flip_pending = '0;
    last_skew_change = 0;
    tx_prbs = prbs_seed(tx_label);
    tx_marker_cycle = 0;
    data_pct = 40;
    sync_errors_next = 0;
    label_errors_next = 0;
    skew_target = rnd(5 * LANE_W);
    ber_per_million = 0;
    flag_pct = 15;
    req_restart = 1'b0;
    req_restart_hold = 0;
    delay_value = rnd(DELAY_STAGES);
    aligned_enable = 1'b1;
    check_pct = 90;
    m_locked = 1'b0;
    m_cand = 1'b0;
    m_alt = 1'b0;
    m_label = 0;
    m_offset = 0;
    m_offset_known = 1'b0;
    m_seeded = 1'b0;
    m_prbs = '0;
    m_uncertain_from = 0;
    m_certain_from = RESTART_GUARD;
    m_loss_time = 0;
    m_lock_time = 0;
    bound_open = 1'b0;
    for (int i = 0; i < CYCLE_RING; i++) begin
      in_restart[i] = 1'b0;
      in_first[i] = 1'b0;
      in_delay[i] = 0;
      out_kind[i] = KIND_FILL;
      out_clean[i] = 1'b0;
      diff_at[i] = 0;
    end
    for (int i = 0; i < LANE_W; i++) begin
      cov_lock_offset[i] = 0;
      cov_flag_offset[i] = 0;
      cov_flag_early[i] = 0;
      cov_flag_late[i] = 0;
      order[i] = i;
    end
    for (int i = LANE_W - 1; i > 0; i--) begin
      int j;
      int keep;
      j = rnd(i + 1);
      keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    bound_restart = cyc - 1;
    bound_periods = 2;
    bound_open = 1'b1;
    wait_lock(2 * P + RESTART_GUARD + 2);

    // Every bit offset, with word skew, random labels and PHY flags
    for (int i = 0; i < LANE_W; i++) begin
      lock_episode(rnd(PHYS_LANES), order[i] + LANE_W * rnd(4), 2);
    end
    lock_episode(FRAMING_LABEL, rnd(4 * LANE_W), 1);
    lock_episode(FIRST_SPARE_LABEL + rnd(SPARE_LANES), rnd(4 * LANE_W), 1);

    tolerance_episode();
    loss_run_episode();
    wait_lock(3 * P);
    other_label_episode();
    no_label_episode(TX_NO_LABEL, 0);
    no_label_episode(TX_NO_LABEL, 1);
    no_label_episode(TX_LABEL_WALK, 0);
    false_sighting_episode();
    restart_wins_episode();
    error_rate_episode(20000, 4);
    slip_episode();
    restart_lane(1 + rnd(4), 2);
    wait_lock(2 * P + RESTART_GUARD + 2);

`ifndef TB_LONG_PERIOD
    // A second pass in random order
    for (int k = 0; k < 12; k++) begin
      case (rnd32() % 8)
        0: lock_episode(rnd(PHYS_LANES), rnd(5 * LANE_W), 1);
        1: tolerance_episode();
        2: loss_run_episode();
        3: other_label_episode();
        4: false_sighting_episode();
        5: restart_wins_episode();
        6: error_rate_episode(2000 + rnd(20000), 3);
        default: slip_episode();
      endcase
      if (!m_locked) wait_lock(3 * P);
    end
`endif
    cycles(2 * P);

    $display("tb_lane_align: seed %0d, period %0d, %0d cycles", seed, P, cyc);
    $display("tb_lane_align: locks by offset %p", cov_lock_offset);
    $display("tb_lane_align: flagged words by offset %p", cov_flag_offset);
    $display("tb_lane_align: %0d good and %0d bad markers", cov_good, cov_bad);
    $display("tb_lane_align: losses %0d by bad markers, %0d by another label, %0d by restart",
             cov_loss_run, cov_loss_other, cov_loss_restart);
    $display("tb_lane_align: %0d PRBS beats checked, %0d bit errors counted, %0d injected",
             cov_prbs_beats, sum_prbs_dut, sum_injected);
    for (int i = 0; i < LANE_W; i++) begin
      check(cov_lock_offset[i] > 0, $sformatf("no lock at offset %0d", i));
      check(cov_flag_offset[i] > 0, $sformatf("no flagged word at offset %0d", i));
      if (i != 0) begin
        check(cov_flag_early[i] > 0 && cov_flag_late[i] > 0, $sformatf(
              "offset %0d: flags not seen on each PHY word of a lane word alone", i));
      end
    end
    check(cov_lock_spare > 0 && cov_lock_framing > 0, "no lock on a spare or framing label");
    check(cov_loss_run > 0 && cov_loss_other > 0 && cov_loss_restart > 0,
          "a loss cause was never reached");
    check(cov_marker_words > 0, "no marker beat checked at the output");
    check(cov_prbs_beats > 0 && cov_prbs_nonzero > 0, "no PRBS errors counted");
    check(sum_prbs_dut == sum_prbs_model, "PRBS error total differs from the model");
    check(cov_restart_wins > 0 && cov_no_lock_runs > 2 && cov_delayed_lock > 0,
          "a directed case was never reached");
    check(cov_tol_bad_over > 0 && cov_tol_good_at_limit > 0,
          "no marker at or just over the sync tolerance");
    $display("tb_lane_align: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
