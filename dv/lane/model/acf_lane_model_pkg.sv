// Transaction-level model of the lane block

`include "acf_lane_tb_defs.svh"

package acf_lane_model_pkg;

  timeunit 1ns; timeprecision 1ps;

  // Build
  localparam int DATA_LANES = 32;
  localparam int SPARE_LANES = 2;
  localparam int PHYS_LANES = DATA_LANES + 1 + SPARE_LANES;
  localparam int AM_PERIOD = `LANE_AM_PERIOD;
  localparam int SKEW_WORDS = 4;
  localparam int FIFO_DEPTH = 16;

  // Line code
  localparam int LANE_W = 10;
  localparam int MARKER_BEATS = 4;
  localparam int FRAMING_LABEL = DATA_LANES;
  localparam int FIRST_SPARE = DATA_LANES + 1;
  localparam int BEAT_W = DATA_LANES * LANE_W;
  localparam int PHY_W = PHYS_LANES * LANE_W;
  localparam int TX_LATENCY = 2;
  localparam int LOG_AM_PERIOD = $clog2(AM_PERIOD);

  typedef bit [LANE_W-1:0] word_t;
  typedef bit [BEAT_W-1:0] beat_t;
  typedef bit [PHY_W-1:0] line_t;
  typedef bit [DATA_LANES-1:0] mask_t;
  typedef bit [PHYS_LANES-1:0][5:0] labels_t;

  localparam word_t SYM_TRAIN = 10'h1B5;
  localparam word_t SYM_IDLE = 10'h072;
  localparam word_t SYM_DATA = 10'h32B;
  localparam word_t SYM_SOC = 10'h28C;
  localparam bit [19:0] SYNC_WORD = 20'h86F89;
  localparam bit [15:0] PRBS_SEED_LOW = 16'hACF1;

  // Framing decode
  localparam int FRAME_TRAIN = 0;
  localparam int FRAME_IDLE = 1;
  localparam int FRAME_DATA = 2;
  localparam int FRAME_SOC = 3;
  localparam int FRAME_BAD = 4;

  // Register defaults the model needs
  localparam int SYNC_TOLERANCE_RESET = 3;
  localparam int LOSS_MARKERS_RESET = 2;

  //--------------------------------------------------------------------
  // Error log and check count
  //--------------------------------------------------------------------
  class acf_lane_log;
    static int errors = 0;
    static longint checks = 0;
    static int max_prints = -1;

    static function void error(string msg);
      errors++;
      if (max_prints < 0 && !$value$plusargs("MAX_ERROR_PRINTS=%d", max_prints)) max_prints = 30;
      if (errors <= max_prints) $display("ERROR [%0t] %s", $realtime, msg);
      else if (errors == max_prints + 1) $display("ERROR further messages suppressed");
    endfunction

    static function void check(bit ok, string msg);
      if (ok) checks++;
      else error(msg);
    endfunction

    static function void passed(longint count = 1);
      checks += count;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Seeded generator for bulk draws
  //--------------------------------------------------------------------
  class acf_lane_rng;
    longint unsigned state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'h5DEE_CE66_D1CE_4E5B;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction

    function bit chance_ppm(int ppm);
      return (next() % 1_000_000) < ppm;
    endfunction

    // Bits to the next error at a rate in ppm, drawn geometrically
    function longint gap_ppm(int ppm);
      real u;
      if (ppm <= 0) return 64'h7FFF_FFFF_FFFF;
      u = (real'(next()) + 1.0) / 4294967297.0;
      return longint'($ln(u) / $ln(1.0 - real'(ppm) * 1.0e-6));
    endfunction

    function beat_t beat();
      beat_t b;
      for (int i = 0; i < BEAT_W; i += 32) b[i+:32] = next();
      return b;
    endfunction

    function void shuffle(ref int values[PHYS_LANES]);
      for (int i = PHYS_LANES - 1; i > 0; i--) begin
        int k, v;
        k = range(0, i);
        v = values[i];
        values[i] = values[k];
        values[k] = v;
      end
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Line code
  //--------------------------------------------------------------------
  function automatic int distance(word_t a, word_t b);
    return $countones(a ^ b);
  endfunction

  function automatic int frame_decode(word_t w);
    if (distance(w, SYM_TRAIN) <= 2) return FRAME_TRAIN;
    if (distance(w, SYM_IDLE) <= 2) return FRAME_IDLE;
    if (distance(w, SYM_DATA) <= 2) return FRAME_DATA;
    if (distance(w, SYM_SOC) <= 2) return FRAME_SOC;
    return FRAME_BAD;
  endfunction

  function automatic string frame_name(int f);
    case (f)
      FRAME_TRAIN: return "TRAIN";
      FRAME_IDLE: return "IDLE";
      FRAME_DATA: return "DATA";
      FRAME_SOC: return "DATA_SOC";
      default: return "undecodable";
    endcase
  endfunction

  function automatic bit [19:0] label_word(int label);
    bit [5:0] l;
    l = 6'(label);
    return {~^l, ^l, l, ~l, l};
  endfunction

  // Label of a label word, or -1 when it fails its check
  function automatic int label_of(bit [19:0] w);
    bit [5:0] l;
    l = w[5:0];
    if (w[11:6] != ~l || w[17:12] != l || w[18] != ^l || w[19] != ~^l) return -1;
    if (int'(l) >= PHYS_LANES) return -1;
    return int'(l);
  endfunction

  function automatic bit [22:0] prbs_seed(int label);
    return {1'b1, 6'(label), PRBS_SEED_LOW};
  endfunction

  function automatic word_t prbs_word(ref bit [22:0] state);
    word_t w;
    for (int i = 0; i < LANE_W; i++) begin
      bit b;
      b = state[22] ^ state[17];
      state = {state[21:0], b};
      w[i] = b;
    end
    return w;
  endfunction

  // Enabled lanes of a repair value, or 0 when it is illegal
  function automatic bit repair_legal(bit [31:0] value);
    bit [63:0] named;
    named = '0;
    for (int j = 0; j < SPARE_LANES; j++) begin
      int lane;
      if (!value[8*j+7]) continue;
      lane = int'(value[8*j+:6]);
      if (lane >= PHYS_LANES || named[lane]) return 0;
      named[lane] = 1;
    end
    return 1;
  endfunction

  // Label of every physical lane under a repair set
  function automatic labels_t repair_labels(bit [31:0] value);
    labels_t labels;
    bit [63:0] failed;
    int next_logical, next_spare;
    failed = '0;
    for (int j = 0; j < SPARE_LANES; j++) if (value[8*j+7]) failed[value[8*j+:6]] = 1;
    next_logical = 0;
    next_spare   = FIRST_SPARE;
    for (int p = 0; p < PHYS_LANES; p++) begin
      if (!failed[p] && next_logical <= FRAMING_LABEL) begin
        labels[p] = 6'(next_logical);
        next_logical++;
      end else begin
        labels[p] = 6'(next_spare);
        next_spare++;
      end
    end
    return labels;
  endfunction

  function automatic word_t lane_word(line_t line, int lane);
    return line[LANE_W*lane+:LANE_W];
  endfunction

  function automatic word_t symbol(beat_t beat, int lane);
    return beat[LANE_W*lane+:LANE_W];
  endfunction

  //--------------------------------------------------------------------
  // Transmit line of one end, cycle by cycle
  //--------------------------------------------------------------------
  localparam int LINE_RESET = 0;
  localparam int LINE_START = 1;
  localparam int LINE_MARKER = 2;
  localparam int LINE_TRAIN = 3;
  localparam int LINE_IDLE = 4;
  localparam int LINE_DATA = 5;

  typedef struct {
    longint cycle;
    int kind;
    int pos;
    int epoch;
    bit active;
    bit ready;
    bit soc;
    longint id;
    beat_t data;
    labels_t labels;
    line_t line;
  } tx_cycle_t;

  typedef struct {
    longint cycle;
    bit active;
    bit [31:0] repair;
  } tx_request_t;

  typedef struct {
    longint cycle;
    longint id;
    bit soc;
    beat_t data;
  } tx_beat_t;

  class acf_lane_tx_model;
    string name;
    bit in_reset;
    longint since_reset;
    int epoch;
    bit active;
    bit [31:0] repair;
    labels_t labels;
    bit [22:0] prbs[PHYS_LANES];
    tx_request_t requests[$];
    tx_beat_t taken[$];
    longint next_id;
    longint beats_sent;
    longint markers;
    longint now;

    localparam int FIRST_MARKER = 5;

    function new(string name);
      this.name = name;
      next_id = 0;
      epoch = 0;
      beats_sent = 0;
      markers = 0;
      reset();
    endfunction

    function void reset();
      in_reset = 1;
      since_reset = 0;
      active = 0;
      repair = '0;
      labels = repair_labels('0);
      requests.delete();
      taken.delete();
    endfunction

    // A CTRL or REPAIR value accepted by the registers in cycle w (its last
    // APB cycle), given as the full register state after the write
    function void request(longint cycle, bit reg_active, bit [31:0] reg_repair);
      tx_request_t r;
      r.cycle  = cycle;
      r.active = reg_active;
      r.repair = reg_repair;
      requests.push_back(r);
    endfunction

    // Ready in the next cycle, for a source that has no design to ask
    function bit ready_next();
      if (in_reset || since_reset + 1 < 3) return 0;
      return active && position(since_reset + 1 + TX_LATENCY) >= MARKER_BEATS;
    endfunction

    function bit pending();
      if (requests.size() == 0) return 0;
      return requests[$].active != active || requests[$].repair != repair;
    endfunction

    // Position in its marker period of the k-th rising edge with rst_n
    // high. A value in cycle n is the one sampled at the edge that ends it,
    // so the first marker, in the fourth cycle after reset, is sampled at
    // the fifth edge.
    function int position(longint k);
      if (k < FIRST_MARKER) return -1;
      return int'((k - FIRST_MARKER) % AM_PERIOD);
    endfunction

    // Position of a cycle of this end's clk, from the current one
    function int position_at(longint cycle);
      if (in_reset) return -1;
      return position(since_reset + (cycle - now));
    endfunction

    function void step(longint cycle, bit rst_n, bit take, bit soc, beat_t data,
                       output tx_cycle_t rec);
      int pos;
      now = cycle;
      rec.cycle = cycle;
      rec.soc = 0;
      rec.id = -1;
      rec.data = '0;
      rec.line = '0;
      rec.ready = 0;
      if (!rst_n) begin
        if (!in_reset) epoch++;
        reset();
        rec.kind = LINE_RESET;
        rec.pos = -1;
        rec.epoch = epoch;
        rec.active = 0;
        rec.labels = labels;
        return;
      end
      in_reset = 0;
      since_reset++;
      pos = position(since_reset);
      rec.pos = pos;
      rec.epoch = epoch;

      // Mode and map change at a marker
      if (pos == 0) begin
        int last;
        last = -1;
        foreach (requests[i]) if (requests[i].cycle <= cycle - 4) last = i;
        if (last >= 0) begin
          active = requests[last].active;
          repair = requests[last].repair;
          labels = repair_labels(repair);
          for (int i = 0; i <= last; i++) void'(requests.pop_front());
        end
        for (int p = 0; p < PHYS_LANES; p++) prbs[p] = prbs_seed(int'(labels[p]));
        markers++;
      end
      rec.active = active;
      rec.labels = labels;

      // Line word of every lane
      if (pos < 0) begin
        rec.kind = LINE_START;
      end else if (pos < MARKER_BEATS) begin
        bit [19:0] sync_or_label;
        rec.kind = LINE_MARKER;
        for (int p = 0; p < PHYS_LANES; p++) begin
          sync_or_label = (pos < 2) ? SYNC_WORD : label_word(int'(labels[p]));
          rec.line[LANE_W*p+:LANE_W] = (pos % 2 == 0) ? sync_or_label[9:0] : sync_or_label[19:10];
        end
      end else begin
        bit have_beat;
        tx_beat_t b;
        have_beat = 0;
        while (taken.size() > 0 && taken[0].cycle < cycle - TX_LATENCY) begin
          acf_lane_log::error($sformatf(
                              "%s: beat %0d taken in cycle %0d never reached the line",
                              name,
                              taken[0].id,
                              taken[0].cycle
                              ));
          void'(taken.pop_front());
        end
        if (taken.size() > 0 && taken[0].cycle == cycle - TX_LATENCY) begin
          b = taken.pop_front();
          have_beat = 1;
          if (!active) begin
            acf_lane_log::error($sformatf("%s: beat %0d taken for a TRAIN cycle", name, b.id));
            have_beat = 0;
          end
        end
        if (!active) rec.kind = LINE_TRAIN;
        else if (have_beat) rec.kind = LINE_DATA;
        else rec.kind = LINE_IDLE;
        if (have_beat) begin
          rec.soc  = b.soc;
          rec.id   = b.id;
          rec.data = b.data;
          beats_sent++;
        end
        for (int p = 0; p < PHYS_LANES; p++) begin
          word_t w;
          int l;
          w = prbs_word(prbs[p]);
          l = int'(labels[p]);
          if (l == FRAMING_LABEL) begin
            if (!active) w = SYM_TRAIN;
            else if (!have_beat) w = SYM_IDLE;
            else w = b.soc ? SYM_SOC : SYM_DATA;
          end else if (l < DATA_LANES && have_beat) begin
            w = symbol(b.data, l);
          end
          rec.line[LANE_W*p+:LANE_W] = w;
        end
      end

      // Ready for a beat that would reach the line two cycles later. A
      // marker already started covers that cycle, so the mode now holds.
      // Ready is low in the first cycle after reset.
      if (since_reset >= 3) begin
        int later;
        later = position(since_reset + TX_LATENCY);
        rec.ready = active && later >= MARKER_BEATS;
      end

      // This cycle's beat
      if (take) begin
        tx_beat_t t;
        t.cycle = cycle;
        t.id = next_id++;
        t.soc = soc;
        t.data = data;
        taken.push_back(t);
      end
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Decoder of a transmit line from its markers and labels alone
  //--------------------------------------------------------------------
  typedef struct {
    longint cycle;
    bit soc;
    beat_t data;
  } line_beat_t;

  class acf_lane_line_decoder;
    string name;
    line_t previous;
    bit previous_valid;
    bit locked;
    int pos;
    int lane_of[64];
    bit labels_ok;
    line_beat_t beats[$];
    longint markers;
    longint faults;

    function new(string name);
      this.name = name;
      clear();
      markers = 0;
      faults  = 0;
    endfunction

    function void clear();
      previous_valid = 0;
      locked = 0;
      pos = 0;
      labels_ok = 0;
    endfunction

    function void fault(string msg);
      faults++;
      acf_lane_log::error($sformatf("%s line: %s", name, msg));
    endfunction

    function void step(longint cycle, bit rst_n, line_t line);
      int sync_lanes;
      if (!rst_n) begin
        clear();
        return;
      end
      sync_lanes = 0;
      if (previous_valid)
        for (int p = 0; p < PHYS_LANES; p++)
        if (lane_word(previous, p) == SYNC_WORD[9:0] && lane_word(line, p) == SYNC_WORD[19:10])
          sync_lanes++;
      if (sync_lanes == PHYS_LANES) begin
        if (locked && pos != AM_PERIOD) fault($sformatf("marker after %0d beats", pos - 1));
        locked = 1;
        pos = 1;
        markers++;
      end else if (locked) begin
        pos++;
        if (pos == AM_PERIOD + 1) fault("marker missing");
      end
      if (locked && pos == 3) begin
        bit [63:0] seen;
        seen = '0;
        labels_ok = 1;
        for (int i = 0; i < 64; i++) lane_of[i] = -1;
        for (int p = 0; p < PHYS_LANES; p++) begin
          int l;
          l = label_of({lane_word(line, p), lane_word(previous, p)});
          if (l < 0 || seen[l]) begin
            labels_ok = 0;
            fault($sformatf("lane %0d label word fails its check or repeats", p));
          end else begin
            seen[l] = 1;
            lane_of[l] = p;
          end
        end
      end
      if (locked && labels_ok && pos >= MARKER_BEATS && pos < AM_PERIOD) begin
        word_t f;
        f = lane_word(line, lane_of[FRAMING_LABEL]);
        if (f == SYM_DATA || f == SYM_SOC) begin
          line_beat_t b;
          b.cycle = cycle;
          b.soc   = (f == SYM_SOC);
          for (int l = 0; l < DATA_LANES; l++)
          b.data[LANE_W*l+:LANE_W] = lane_word(line, lane_of[l]);
          beats.push_back(b);
        end else if (f != SYM_IDLE && f != SYM_TRAIN) begin
          fault($sformatf("framing word 0x%03h is no symbol", f));
        end
      end
      previous = line;
      previous_valid = 1;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // What one channel delivered to a receiver, as the model reads it
  //--------------------------------------------------------------------
  localparam int CH_NORMAL = 0;
  localparam int CH_STUCK0 = 1;
  localparam int CH_STUCK1 = 2;
  localparam int CH_NOISE = 3;

  localparam int FAULT_MODE = 0;
  localparam int FAULT_DELAY = 1;
  localparam int FAULT_SOURCE = 2;

  typedef struct {
    longint j;
    int lane;
    int kind;
    int value;
  } line_fault_t;

  class acf_lane_line_record;
    localparam int RING = 4096;
    string name;
    word_t words[PHYS_LANES][RING];
    bit flags[PHYS_LANES][RING];
    realtime sampled[RING];
    longint last_j;
    int delay[PHYS_LANES];
    int source[PHYS_LANES];
    int mode[PHYS_LANES];
    line_fault_t faults[$];
    longint bits_flipped;
    longint words_flagged;

    function new(string name);
      this.name = name;
      last_j = -1;
      bits_flipped = 0;
      words_flagged = 0;
      for (int r = 0; r < PHYS_LANES; r++) begin
        delay[r]  = 0;
        source[r] = r;
        mode[r]   = CH_NORMAL;
      end
    endfunction

    function void add_fault(longint j, int lane, int kind, int value);
      line_fault_t f;
      f.j = j;
      f.lane = lane;
      f.kind = kind;
      f.value = value;
      faults.push_back(f);
    endfunction

    function bit held(longint j);
      return j >= 0 && j <= last_j && j > last_j - RING;
    endfunction

    function word_t word(int lane, longint j);
      if (!held(j)) return '0;
      return words[lane][int'(j%RING)];
    endfunction

    function bit flag(int lane, longint j);
      if (!held(j)) return 0;
      return flags[lane][int'(j%RING)];
    endfunction

    // Receive lane's bits [10t + d, 10t + d + 9], the word that carries
    // the far end's word t when the lane is aligned at delay d
    function word_t aligned(int lane, longint t, int d);
      longint first;
      longint j;
      int offset;
      bit [2*LANE_W-1:0] pair;
      first = LANE_W * t + d;
      j = first / LANE_W;
      offset = int'(first % LANE_W);
      pair = {word(lane, j + 1), word(lane, j)};
      return word_t'(pair >> offset);
    endfunction

    function bit aligned_flag(int lane, longint t, int d);
      longint first;
      longint j;
      first = LANE_W * t + d;
      j = first / LANE_W;
      return flag(lane, j) || (first % LANE_W != 0 && flag(lane, j + 1));
    endfunction

    // Index of the receive word that completes word t at delay d
    function longint last_word(longint t, int d);
      return (LANE_W * t + d + LANE_W - 1) / LANE_W;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Expected beats at a receiver
  //--------------------------------------------------------------------
  localparam int ITEM_BEAT = 0;
  localparam int ITEM_FAKE = 1;
  localparam int ITEM_ERASED = 2;

  typedef struct {
    longint t;
    longint id;
    int kind;
    bit optional;
    bit soc;
    beat_t data;
    mask_t must;
    mask_t may;
    mask_t any;
    mask_t changed;
    longint last_j;
  } rx_item_t;

  // A beat seen at rx_out
  typedef struct {
    longint index;
    realtime at;
    longint horizon;
    bit soc;
    beat_t data;
    mask_t erase;
    mask_t erase_must;
    mask_t erase_may;
  } rx_seen_t;

  localparam int LANE_OFF = 0;
  localparam int LANE_MAYBE = 1;
  localparam int LANE_ON = 2;

  localparam int RANGE_IN = 0;
  localparam int RANGE_MAYBE = 1;
  localparam int RANGE_OUT = 2;

  // Delivery state of the framing rules
  localparam int DS_NONE = 0;
  localparam int DS_UNSURE = 1;
  localparam int DS_WAIT = 2;
  localparam int DS_WAIT_OR_RUN = 3;
  localparam int DS_RUN = 4;
  localparam int DS_STOP = 5;

  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  typedef struct {
    longint t;
    int kind;
    int value;
  } rx_event_t;

  localparam int EV_RESET_BEGIN = 0;
  localparam int EV_RESET_END = 1;
  localparam int EV_RESTART = 2;
  localparam int EV_THRESH = 3;
  localparam int EV_CLEAR = 4;

  //--------------------------------------------------------------------
  // Receive prediction of one direction, in the far end's transmit cycles
  //--------------------------------------------------------------------
  class acf_lane_rx_model;
    // Cycles of the far clock by which the model follows the line, beats
    // that may still be in the receive pipeline at a reset or restart,
    // and the margins of the lock and loss bounds
    localparam int LAG = 40;
    localparam int PIPE_SLACK = 48;
    localparam int ALIGN_SLACK = 64;
    localparam int UNLOCK_SLACK = 8;
    localparam int FAULT_LEAD = 16;
    localparam int HISTORY = 8192;

    string name;
    acf_lane_line_record line;

    // Far transmit cycles
    tx_cycle_t history[HISTORY];
    longint newest;
    longint processed;
    longint last_marker;

    // Lanes
    int state[PHYS_LANES];
    int target[PHYS_LANES];
    longint deadline[PHYS_LANES];
    longint lock_from[PHYS_LANES];
    int delay[PHYS_LANES];
    int label[PHYS_LANES];
    longint phase[PHYS_LANES];
    int bad[PHYS_LANES];
    longint may_from[PHYS_LANES];
    // Receive word of the lane's latest channel fault
    longint fault_j[PHYS_LANES];
    bit [22:0] prbs[PHYS_LANES];
    bit prbs_valid[PHYS_LANES];
    longint prbs_errors[PHYS_LANES];
    longint prbs_unsure[PHYS_LANES];
    longint losses[PHYS_LANES];
    longint bad_markers[PHYS_LANES];

    // Label each lane holds in this cycle, and how surely (2 surely,
    // 1 perhaps, 0 not), for the framing lane and for data lanes
    int hold_label[PHYS_LANES];
    int hold_frame[PHYS_LANES];
    int hold_data[PHYS_LANES];
    int hold_delay[PHYS_LANES];

    // Common marker time and delivery
    bit t_valid;
    int t_delay;
    longint grid;
    int dstate;
    int since_bad;
    longint framing_down_from;
    bit in_reset;
    int sync_tolerance;
    int loss_markers;
    rx_event_t events[$];
    longint optional_from;
    longint optional_to;

    // Expected beats, consumed by the scoreboard
    rx_item_t items[$];
    longint items_made;
    longint beats_lost_to_framing;
    longint restarts;
    longint undecodable;
    longint fakes;
    longint stops;

    function new(string name, acf_lane_line_record line);
      this.name = name;
      this.line = line;
      newest = -1;
      processed = -1;
      last_marker = -1;
      items_made = 0;
      beats_lost_to_framing = 0;
      restarts = 0;
      undecodable = 0;
      fakes = 0;
      stops = 0;
      sync_tolerance = SYNC_TOLERANCE_RESET;
      loss_markers = LOSS_MARKERS_RESET;
      in_reset = 1;
      optional_from = NEVER;
      optional_to = NEVER;
      for (int r = 0; r < PHYS_LANES; r++) begin
        state[r] = LANE_OFF;
        target[r] = LANE_OFF;
        deadline[r] = NEVER;
        lock_from[r] = NEVER;
        may_from[r] = NEVER;
        fault_j[r] = -1;
        prbs_valid[r] = 0;
        prbs_errors[r] = 0;
        prbs_unsure[r] = 0;
        losses[r] = 0;
        bad_markers[r] = 0;
        label[r] = -1;
        hold_label[r] = -1;
        hold_frame[r] = 0;
        hold_data[r] = 0;
        hold_delay[r] = 0;
      end
      t_valid = 0;
      dstate = DS_NONE;
      since_bad = 1000;
      framing_down_from = 0;
    endfunction

    //------------------------------------------------------------------
    // Inputs
    //------------------------------------------------------------------
    function void push_tx(tx_cycle_t rec);
      history[int'(rec.cycle%HISTORY)] = rec;
      newest = rec.cycle;
    endfunction

    function tx_cycle_t tx_at(longint t);
      tx_cycle_t rec;
      if (t < 0 || t > newest || t <= newest - HISTORY) begin
        rec.cycle = t;
        rec.kind = LINE_RESET;
        rec.pos = -1;
        rec.id = -1;
        rec.labels = repair_labels('0);
        return rec;
      end
      return history[int'(t%HISTORY)];
    endfunction

    // An event at the receiver, stamped with the far end's cycle. Beats
    // that may still be in the receive pipeline become optional.
    function void add_event(longint t, int kind, int value = 0);
      rx_event_t e;
      e.t = t;
      e.kind = kind;
      e.value = value;
      events.push_back(e);
      if (kind == EV_RESET_BEGIN || kind == EV_RESTART) begin
        if (optional_to != NEVER && optional_to >= t - PIPE_SLACK) begin
          if (optional_to < t) optional_to = t;
        end else begin
          optional_from = t - PIPE_SLACK;
          optional_to   = t;
        end
        foreach (items[i]) if (items[i].t >= optional_from) items[i].optional = 1;
      end
    endfunction

    // Follow the line as far as the channel has delivered it
    function void advance();
      while (processed + 1 <= newest - LAG && processed + 1 + LAG <= line.last_j) begin
        processed++;
        step(processed);
      end
    endfunction

    //------------------------------------------------------------------
    // Lane state
    //------------------------------------------------------------------
    function bit far_sending(tx_cycle_t x);
      return x.kind != LINE_RESET && x.kind != LINE_START;
    endfunction

    function bit clean(int r, tx_cycle_t x);
      return line.mode[r] == CH_NORMAL && far_sending(x);
    endfunction

    // A lane that may be locked from cycle lock; a new search cannot lock
    // within its first period
    function void to_maybe(int r, int goal, longint due, longint lock);
      state[r] = LANE_MAYBE;
      target[r] = goal;
      deadline[r] = due;
      lock_from[r] = lock;
    endfunction

    function void start_search(int r, longint t, tx_cycle_t x, int periods);
      if (clean(r, x)) to_maybe(r, LANE_ON, t + periods * AM_PERIOD + ALIGN_SLACK, t + AM_PERIOD);
      else begin
        state[r] = LANE_OFF;
        deadline[r] = NEVER;
      end
      may_from[r] = NEVER;
    endfunction

    function void unlock(int r, longint t);
      losses[r]++;
      to_maybe(r, LANE_OFF, t + UNLOCK_SLACK, t);
      may_from[r] = NEVER;
    endfunction

    function void restart(longint t, tx_cycle_t x);
      restarts++;
      for (int r = 0; r < PHYS_LANES; r++) start_search(r, t, x, 4);
      t_valid = 0;
      framing_down_from = t;
      if (dstate != DS_NONE) dstate = DS_UNSURE;
    endfunction

    function void resolve(int r, longint t, tx_cycle_t x);
      if (target[r] == LANE_OFF) begin
        state[r] = LANE_OFF;
        deadline[r] = NEVER;
        if (clean(r, x)) start_search(r, t, x, 4);
        return;
      end
      if (!clean(r, x) || last_marker < 0) begin
        state[r] = LANE_OFF;
        deadline[r] = NEVER;
        return;
      end
      state[r] = LANE_ON;
      deadline[r] = NEVER;
      delay[r] = line.delay[r];
      label[r] = int'(x.labels[line.source[r]]);
      phase[r] = last_marker % AM_PERIOD;
      bad[r] = 0;
      may_from[r] = NEVER;
      prbs_valid[r] = 0;
      if (label[r] == FRAMING_LABEL && !t_valid) begin
        t_valid = 1;
        t_delay = delay[r];
        grid = phase[r];
      end
    endfunction

    function int range_of(int d);
      if (!t_valid) return RANGE_OUT;
      d = d - t_delay;
      if (d < 0) d = -d;
      if (d <= SKEW_WORDS * LANE_W) return RANGE_IN;
      if (d >= (SKEW_WORDS + 1) * LANE_W) return RANGE_OUT;
      return RANGE_MAYBE;
    endfunction

    // Labels held in this cycle
    function void holders(longint t, tx_cycle_t x);
      for (int r = 0; r < PHYS_LANES; r++) begin
        hold_label[r] = -1;
        hold_frame[r] = 0;
        hold_data[r]  = 0;
        if (state[r] == LANE_ON) begin
          int rg;
          rg = range_of(delay[r]);
          hold_label[r] = label[r];
          hold_delay[r] = delay[r];
          hold_frame[r] = (rg == RANGE_IN) ? 2 : (rg == RANGE_MAYBE) ? 1 : 0;
          hold_data[r] = (hold_frame[r] == 2 && may_from[r] <= t) ? 1 : hold_frame[r];
        end else if (state[r] == LANE_MAYBE) begin
          if (target[r] == LANE_ON) begin
            hold_label[r] = int'(x.labels[line.source[r]]);
            hold_delay[r] = line.delay[r];
          end else begin
            hold_label[r] = label[r];
            hold_delay[r] = delay[r];
          end
          hold_frame[r] = (t_valid && range_of(hold_delay[r]) == RANGE_OUT) ? 0 : 1;
          hold_data[r]  = hold_frame[r];
        end
      end
    endfunction

    // The lane that surely holds the framing label, -1 for none, -2 when
    // that is not known
    function int framing_source();
      int sure, maybe, lane;
      sure  = 0;
      maybe = 0;
      lane  = -1;
      for (int r = 0; r < PHYS_LANES; r++) begin
        if (hold_label[r] != FRAMING_LABEL) continue;
        if (hold_frame[r] == 2) begin
          sure++;
          lane = r;
        end else if (hold_frame[r] == 1) maybe++;
      end
      if (sure == 1 && maybe == 0) return lane;
      if (sure >= 2) return -1;
      if (maybe > 0) return -2;
      return -1;
    endfunction

    //------------------------------------------------------------------
    // One far transmit cycle
    //------------------------------------------------------------------
    function void step(longint t);
      tx_cycle_t x;
      x = tx_at(t);
      if (x.kind == LINE_MARKER && x.pos == 0) last_marker = t;
      apply_events(t, x);
      apply_faults(t, x);
      if (in_reset) return;

      for (int r = 0; r < PHYS_LANES; r++)
      if (state[r] == LANE_MAYBE && t >= deadline[r]) resolve(r, t, x);

      // A lane whose far end stopped sending cannot lock, and one that
      // comes back starts its search
      for (int r = 0; r < PHYS_LANES; r++)
      if (state[r] == LANE_MAYBE && target[r] == LANE_ON && !clean(r, x))
        to_maybe(r, LANE_OFF, t + (loss_markers + 1) * AM_PERIOD + ALIGN_SLACK, lock_from[r]);
      else if (state[r] == LANE_OFF && clean(r, x)) start_search(r, t, x, 4);

      marker_checks(t, x);
      holders(t, x);
      lost_lanes(t, x);
      beat(t, x);
    endfunction

    function void apply_events(longint t, tx_cycle_t x);
      while (events.size() > 0 && events[0].t <= t) begin
        rx_event_t e;
        e = events.pop_front();
        case (e.kind)
          EV_RESET_BEGIN: begin
            in_reset = 1;
            for (int r = 0; r < PHYS_LANES; r++) begin
              state[r] = LANE_OFF;
              deadline[r] = NEVER;
              prbs_errors[r] = 0;
              prbs_unsure[r] = 0;
              losses[r] = 0;
              bad_markers[r] = 0;
              hold_label[r] = -1;
              hold_frame[r] = 0;
              hold_data[r] = 0;
            end
            t_valid = 0;
            dstate  = DS_NONE;
            if (e.value != 0) begin
              sync_tolerance = SYNC_TOLERANCE_RESET;
              loss_markers   = LOSS_MARKERS_RESET;
            end
          end
          EV_RESET_END: begin
            in_reset = 0;
            dstate   = DS_UNSURE;
            restart(t, x);
          end
          EV_RESTART: if (!in_reset) restart(t, x);
          EV_THRESH: begin
            sync_tolerance = e.value & 7;
            loss_markers   = (e.value >> 8) & 7;
          end
          EV_CLEAR:
          for (int r = 0; r < PHYS_LANES; r++) begin
            prbs_unsure[r] += prbs_errors[r];
            prbs_errors[r] = 0;
            losses[r] = 0;
            bad_markers[r] = 0;
          end
          default: ;
        endcase
      end
    endfunction

    function void apply_faults(longint t, tx_cycle_t x);
      while (line.faults.size() > 0 && line.faults[0].j <= t + FAULT_LEAD) begin
        line_fault_t f;
        int r;
        f = line.faults.pop_front();
        r = f.lane;
        fault_j[r] = f.j;
        if (in_reset) continue;
        case (state[r])
          LANE_ON: if (may_from[r] == NEVER) may_from[r] = t;
          LANE_MAYBE:
          if (clean(r, x))
            to_maybe(r, LANE_ON, t + (loss_markers + 5) * AM_PERIOD + ALIGN_SLACK, lock_from[r]);
          else
            to_maybe(r, LANE_OFF, t + (loss_markers + 1) * AM_PERIOD + ALIGN_SLACK, lock_from[r]);
          default: start_search(r, t, x, 4);
        endcase
      end
    endfunction

    function void marker_checks(longint t, tx_cycle_t x);
      for (int r = 0; r < PHYS_LANES; r++) begin
        bit [19:0] sync;
        int errors, l, loss;
        if (state[r] != LANE_ON) continue;
        if ((t - 3 - phase[r]) % AM_PERIOD != 0) continue;
        sync = {line.aligned(r, t - 2, delay[r]), line.aligned(r, t - 3, delay[r])};
        errors = $countones(sync ^ SYNC_WORD);
        l = label_of({line.aligned(r, t, delay[r]), line.aligned(r, t - 1, delay[r])});
        loss = (loss_markers == 0) ? 1 : loss_markers;
        if (errors <= sync_tolerance && l == label[r]) begin
          bad[r] = 0;
          // A marker sent before the fault reached the lane clears nothing
          if (clean(r, x) && (LANE_W * (t - 3) + delay[r]) / LANE_W >= fault_j[r])
            may_from[r] = NEVER;
          if (label[r] == FRAMING_LABEL && dstate == DS_STOP && framing_source() == r)
            dstate = DS_WAIT;
        end else if (errors <= sync_tolerance && l >= 0) begin
          bad_markers[r]++;
          unlock(r, t);
        end else begin
          bad[r]++;
          bad_markers[r]++;
          if (bad[r] >= loss) unlock(r, t);
        end
      end
    endfunction

    // Restart when the last aligned lane is lost, or when the framing lane
    // has not been aligned for four periods. A lane in its first search
    // period cannot be aligned. A framing lane that is only searching does
    // not hold the count back, and the count runs past the lock bound, so
    // that a restart the design may or may not make leaves every lane
    // uncertain.
    function void lost_lanes(longint t, tx_cycle_t x);
      bit any, framing;
      longint due, expiry;
      any = 0;
      framing = 0;
      due = NEVER;
      for (int r = 0; r < PHYS_LANES; r++) begin
        if (hold_frame[r] != 0 && (state[r] == LANE_ON || t >= lock_from[r])) any = 1;
        if (hold_label[r] != FRAMING_LABEL) continue;
        if (hold_frame[r] == 2) framing = 1;
        else if (state[r] == LANE_MAYBE && target[r] == LANE_ON && deadline[r] < due)
          due = deadline[r];
      end
      if (framing) framing_down_from = t;
      expiry = framing_down_from + 4 * AM_PERIOD + ALIGN_SLACK;
      if ((t_valid && !any) || (t > expiry && due > expiry)) begin
        restart(t, x);
        holders(t, x);
      end
    endfunction

    // Beats of far cycles from..to may be missing
    function void tolerate(longint from, longint to);
      optional_from = from;
      optional_to   = to;
      foreach (items[i])
      if (items[i].t >= optional_from && items[i].t <= optional_to) items[i].optional = 1;
    endfunction

    //------------------------------------------------------------------
    // Framing rules and the expected beat
    //------------------------------------------------------------------
    function void beat(longint t, tx_cycle_t x);
      int fs, f, pos, kind;

      // Delivery state follows the framing lane's source
      fs = framing_source();
      if (fs == -1) begin
        if (dstate != DS_STOP) dstate = DS_WAIT;
      end else if (fs == -2) begin
        dstate = DS_UNSURE;
      end else if (dstate == DS_UNSURE) begin
        dstate = DS_WAIT_OR_RUN;
      end else if (dstate == DS_NONE) begin
        dstate = DS_WAIT;
      end

      if (t_valid) pos = int'((t - grid) % AM_PERIOD);
      else if (x.kind == LINE_MARKER) pos = x.pos;
      else pos = MARKER_BEATS;
      if (pos < 0) pos += AM_PERIOD;

      // Receiver's PRBS is seeded at its markers
      if (pos == 0)
        for (int r = 0; r < PHYS_LANES; r++) begin
          prbs[r] = prbs_seed(label[r]);
          prbs_valid[r] = state[r] == LANE_ON;
        end
      if (pos < MARKER_BEATS) return;
      if (since_bad < 1000) since_bad++;

      if (fs >= 0) f = frame_decode(line.aligned(fs, t, delay[fs]));
      else if (fs == -2) f = framing_guess(x);
      else f = -1;
      prbs_check(t, f, fs);
      kind = (x.kind == LINE_DATA) ? ITEM_BEAT : ITEM_FAKE;

      if (f < 0 || f == FRAME_TRAIN || f == FRAME_IDLE) begin
        if (x.kind == LINE_DATA) beats_lost_to_framing++;
        return;
      end

      if (f == FRAME_BAD) begin
        bit stop;
        undecodable++;
        stop = since_bad <= 8;
        since_bad = 0;
        if (x.kind == LINE_DATA) beats_lost_to_framing++;
        if (stop) stops++;
        case (dstate)
          DS_UNSURE: add_item(t, x, ITEM_ERASED, 1, 1);
          DS_WAIT_OR_RUN:
          if (stop) dstate = DS_STOP;
          else add_item(t, x, ITEM_ERASED, 1, 1);
          DS_RUN:
          if (stop) dstate = DS_STOP;
          else add_item(t, x, ITEM_ERASED, 1, 0);
          DS_WAIT: if (stop) dstate = DS_STOP;
          default: ;
        endcase
        return;
      end

      // DATA or DATA_SOC
      case (dstate)
        DS_RUN: add_item(t, x, kind, f == FRAME_SOC, 0);
        DS_WAIT:
        if (f == FRAME_SOC) begin
          dstate = DS_RUN;
          add_item(t, x, kind, 1, 0);
        end
        DS_WAIT_OR_RUN: begin
          add_item(t, x, kind, f == FRAME_SOC, f != FRAME_SOC);
          if (f == FRAME_SOC) dstate = DS_RUN;
        end
        DS_UNSURE: add_item(t, x, kind, f == FRAME_SOC, 1);
        default: if (x.kind == LINE_DATA) beats_lost_to_framing++;
      endcase
    endfunction

    // Framing decode while its source is not known: the lane that may hold
    // it, or else what was sent
    function int framing_guess(tx_cycle_t x);
      for (int r = 0; r < PHYS_LANES; r++)
      if (hold_label[r] == FRAMING_LABEL && hold_frame[r] != 0)
        return frame_decode(line.aligned(r, x.cycle, hold_delay[r]));
      if (x.kind == LINE_DATA) return x.soc ? FRAME_SOC : FRAME_DATA;
      return FRAME_IDLE;
    endfunction

    // PRBS errors the receiver counts: exactly where the lane and the
    // framing decode are known, and as a margin elsewhere
    function void prbs_check(longint t, int f, int fs);
      for (int r = 0; r < PHYS_LANES; r++) begin
        word_t expected;
        int errors;
        bit spare;
        if (state[r] != LANE_ON || !prbs_valid[r]) continue;
        expected = prbs_word(prbs[r]);
        if (label[r] == FRAMING_LABEL) continue;
        spare = label[r] > FRAMING_LABEL;
        if (!spare && f != FRAME_TRAIN && f != FRAME_IDLE && fs != -2) continue;
        errors = distance(line.aligned(r, t, delay[r]), expected);
        if (errors == 0 || hold_frame[r] == 0) continue;
        if (hold_frame[r] == 2 && (fs >= 0 || spare)) prbs_errors[r] += errors;
        else prbs_unsure[r] += errors;
      end
    endfunction

    function void add_item(longint t, tx_cycle_t x, int kind, bit soc, bit optional);
      rx_item_t it;
      int sure[DATA_LANES];
      int maybe[DATA_LANES];
      int source[DATA_LANES];
      bit differ[DATA_LANES];
      word_t value[DATA_LANES];
      int fs;
      it.t = t;
      it.id = (kind == ITEM_BEAT) ? x.id : -1;
      it.kind = kind;
      it.optional = optional || (t >= optional_from && t <= optional_to);
      it.soc = soc;
      it.data = '0;
      it.must = '0;
      it.may = '0;
      it.any = '0;
      it.changed = '0;
      it.last_j = -1;
      items_made++;
      if (kind == ITEM_FAKE) fakes++;
      if (kind == ITEM_ERASED) begin
        it.must = '1;
        it.any  = '1;
        items.push_back(it);
        return;
      end

      for (int l = 0; l < DATA_LANES; l++) begin
        sure[l]   = 0;
        maybe[l]  = 0;
        source[l] = -1;
        differ[l] = 0;
        value[l]  = '0;
      end
      for (int r = 0; r < PHYS_LANES; r++) begin
        int l;
        word_t w;
        l = hold_label[r];
        if (l < 0 || l >= DATA_LANES || hold_data[r] == 0) continue;
        if (hold_data[r] == 2) sure[l]++;
        else maybe[l]++;
        w = line.aligned(r, t, hold_delay[r]);
        if (source[l] < 0) begin
          source[l] = r;
          value[l]  = w;
        end else if (w != value[l]) differ[l] = 1;
      end

      for (int l = 0; l < DATA_LANES; l++) begin
        int r;
        r = source[l];
        if (sure[l] >= 2 || r < 0) begin
          it.must[l] = 1;
          it.any[l]  = 1;
          continue;
        end
        if (differ[l]) it.any[l] = 1;
        it.data[LANE_W*l+:LANE_W] = value[l];
        if (kind == ITEM_BEAT && value[l] != symbol(x.data, l)) it.changed[l] = 1;
        if (sure[l] == 1 && maybe[l] == 0) begin
          if (line.aligned_flag(r, t, hold_delay[r])) it.must[l] = 1;
          if (line.last_word(t, hold_delay[r]) > it.last_j)
            it.last_j = line.last_word(t, hold_delay[r]);
        end else begin
          it.may[l] = 1;
        end
      end
      fs = framing_source();
      if (fs >= 0 && line.last_word(t, delay[fs]) > it.last_j)
        it.last_j = line.last_word(t, delay[fs]);
      items.push_back(it);
    endfunction

    //------------------------------------------------------------------
    // Queries for tests
    //------------------------------------------------------------------
    function bit synced();
      return !in_reset && dstate == DS_RUN && framing_source() >= 0;
    endfunction

    // Every lane whose channel is clean is surely aligned
    function bit settled();
      if (!synced()) return 0;
      for (int r = 0; r < PHYS_LANES; r++) if (state[r] == LANE_MAYBE) return 0;
      return 1;
    endfunction

    function bit lane_aligned(int r);
      return state[r] == LANE_ON && range_of(delay[r]) == RANGE_IN;
    endfunction

    function bit lane_out_of_range(int r);
      return state[r] == LANE_ON && range_of(delay[r]) == RANGE_OUT;
    endfunction
  endclass

  // A delivered beat and the expected beat it matched, kept for fault tests
  typedef struct {
    longint t;
    longint id;
    int kind;
    bit soc;
    mask_t erase;
    mask_t changed;
  } rx_kept_t;

  //--------------------------------------------------------------------
  // In-order comparison of rx_out with the expected beats
  //--------------------------------------------------------------------
  class acf_lane_scoreboard;
    string name;
    acf_lane_rx_model model;
    rx_seen_t seen[$];
    longint delivered;
    longint matched_beats;
    longint fake_beats;
    longint erased_beats;
    longint lost;
    longint skipped;
    longint resumes;
    longint erased_symbols;
    longint changed_symbols;
    longint unexpected;
    longint seen_count;
    longint last_id;
    realtime latency_min;
    realtime latency_max;
    longint latency_count;
    bit measure_latency;
    real clock_period;
    bit clean_armed;
    longint clean_from;
    realtime clean_at;
    longint search_limit;

    // Matched beats, kept while keep_beats is set
    bit keep_beats;
    rx_kept_t kept[$];

    function new(string name, acf_lane_rx_model model);
      this.name = name;
      this.model = model;
      delivered = 0;
      matched_beats = 0;
      fake_beats = 0;
      erased_beats = 0;
      lost = 0;
      skipped = 0;
      resumes = 0;
      erased_symbols = 0;
      changed_symbols = 0;
      unexpected = 0;
      seen_count = 0;
      last_id = -1;
      measure_latency = 0;
      clock_period = 1.0;
      clean_armed = 0;
      search_limit = 4 * AM_PERIOD + 256;
      clear_latency();
      keep_beats = 0;
    endfunction

    // Counts of a new part of a test; beats still expected stay
    function void clear_counts();
      delivered = 0;
      matched_beats = 0;
      fake_beats = 0;
      erased_beats = 0;
      lost = 0;
      skipped = 0;
      resumes = 0;
      erased_symbols = 0;
      changed_symbols = 0;
      unexpected = 0;
    endfunction

    // Time of the first beat sent from far cycle t on that arrives with
    // no symbol erased
    function void arm_clean(longint t);
      clean_armed = 1;
      clean_from  = t;
    endfunction

    function void clear_latency();
      latency_min   = 1.0e30;
      latency_max   = -1.0e30;
      latency_count = 0;
    endfunction

    function void add(rx_seen_t s);
      s.index = seen_count++;
      seen.push_back(s);
    endfunction

    // Compare every seen beat whose expected beat the model has reached
    function void process();
      while (seen.size() > 0 && model.processed >= seen[0].horizon) compare(seen.pop_front());
    endfunction

    function bit identical(rx_item_t it, rx_seen_t s);
      int compared;
      if (it.soc != s.soc) return 0;
      if (it.kind == ITEM_ERASED) return s.erase == '1;
      compared = 0;
      for (int l = 0; l < DATA_LANES; l++) begin
        if (s.erase[l] || it.any[l]) continue;
        if (symbol(s.data, l) != symbol(it.data, l)) return 0;
        compared++;
      end
      if (compared > 0) return 1;
      return (s.erase | it.must | it.may | it.any | s.erase_may) == '1;
    endfunction

    function void compare(rx_seen_t s);
      int found;
      rx_item_t it;
      mask_t must, may, wrong;
      delivered++;
      found = -1;
      for (int i = 0; i < model.items.size() && i < search_limit; i++) begin
        if (identical(model.items[i], s)) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        unexpected++;
        acf_lane_log::error($sformatf(
                            "%s: beat %0d at rx_out (soc %0b, erase 0x%08h) matches no expected beat; next expected %s",
                            name,
                            s.index,
                            s.soc,
                            s.erase,
                            next_text()
                            ));
        return;
      end

      // Beats passed over
      for (int i = 0; i < found; i++) begin
        rx_item_t gone;
        gone = model.items.pop_front();
        skipped++;
        if (!gone.optional) begin
          lost++;
          acf_lane_log::error($sformatf(
                              "%s: %s of cycle %0d (id %0d) was not delivered",
                              name,
                              gone.kind == ITEM_ERASED ? "erased beat" : "beat",
                              gone.t,
                              gone.id
                              ));
        end
      end
      it = model.items.pop_front();
      if (keep_beats) begin
        rx_kept_t m;
        m.t = it.t;
        m.id = it.id;
        m.kind = it.kind;
        m.soc = s.soc;
        m.erase = s.erase;
        m.changed = it.changed;
        kept.push_back(m);
      end
      if (found > 0) begin
        resumes++;
        acf_lane_log::check(
            s.soc && it.kind != ITEM_ERASED, $sformatf(
            "%s: delivery resumed at beat id %0d without a codeword start", name, it.id));
      end

      // Erasures
      must = it.must | s.erase_must;
      may  = it.must | it.may | s.erase_must | s.erase_may;
      if (it.kind == ITEM_ERASED) may = '1;
      wrong = (must & ~s.erase) | (s.erase & ~may);
      acf_lane_log::check(wrong == '0, $sformatf(
                          "%s: beat id %0d of cycle %0d erase 0x%08h, must 0x%08h, may 0x%08h",
                          name,
                          it.id,
                          it.t,
                          s.erase,
                          must,
                          may
                          ));
      erased_symbols += $countones(s.erase);
      changed_symbols += $countones(it.changed & ~s.erase);
      if (clean_armed && it.kind == ITEM_BEAT && it.t >= clean_from && s.erase == '0) begin
        clean_armed = 0;
        clean_at = s.at;
      end
      case (it.kind)
        ITEM_BEAT: begin
          matched_beats++;
          if (it.id <= last_id)
            acf_lane_log::error($sformatf("%s: beat id %0d after id %0d", name, it.id, last_id));
          last_id = it.id;
        end
        ITEM_FAKE: fake_beats++;
        default:   erased_beats++;
      endcase

      if (measure_latency && it.last_j >= 0 && model.line.held(it.last_j)) begin
        realtime cycles;
        cycles = (s.at - model.line.sampled[int'(it.last_j%acf_lane_line_record::RING)]) /
            clock_period;
        if (cycles < latency_min) latency_min = cycles;
        if (cycles > latency_max) latency_max = cycles;
        latency_count++;
      end
    endfunction

    function string next_text();
      if (model.items.size() == 0) return "none";
      return $sformatf(
          "id %0d of cycle %0d (soc %0b%s)",
          model.items[0].id,
          model.items[0].t,
          model.items[0].soc,
          model.items[0].optional ? ", optional" : ""
      );
    endfunction

    // Expected beats left when nothing more is coming
    function void finish();
      int missing;
      process();
      missing = 0;
      foreach (model.items[i]) if (!model.items[i].optional) missing++;
      acf_lane_log::check(
          missing == 0, $sformatf(
          "%s: %0d expected beats never delivered, first %s", name, missing, next_text()));
      acf_lane_log::check(seen.size() == 0, $sformatf(
                          "%s: %0d beats seen but not compared", name, seen.size()));
    endfunction

    function int pending();
      int count;
      count = 0;
      foreach (model.items[i]) if (!model.items[i].optional) count++;
      return count;
    endfunction

    function void print();
      $display(
          "%s: %0d beats delivered, %0d matched, %0d made up by framing noise, %0d erased for undecodable framing, %0d passed over (%0d lost), %0d erased and %0d changed symbols",
          name, delivered, matched_beats, fake_beats, erased_beats, skipped, lost, erased_symbols,
          changed_symbols);
    endfunction
  endclass

endpackage
