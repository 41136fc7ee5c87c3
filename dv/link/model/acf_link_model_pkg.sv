// Transaction-level model of the flit link layer

`include "acf_link_tb_defs.svh"

package acf_link_model_pkg;

  timeunit 1ns; timeprecision 1ps;

  // Build
  localparam int LINE_W = `LINK_LINE_W;
  localparam int FLIT_BEATS = `LINK_FLIT_BEATS;
  localparam int SEQ_W = `LINK_SEQ_W;
  localparam int TX_FLITS = `LINK_TX_FLITS;
  localparam int RX_FLITS = `LINK_RX_FLITS;
  localparam int CRC_W = `LINK_CRC_W;
  localparam bit [63:0] CRC_POLY = `LINK_CRC_POLY;

  localparam int FLIT_W = LINE_W * FLIT_BEATS;
  localparam int OUT_W = 2 * LINE_W;
  localparam int HDR_W = (LINE_W >= 64) ? 64 : LINE_W;
  localparam int SEQ_NUMS = 1 << SEQ_W;
  localparam int SEQ_MASK = SEQ_NUMS - 1;
  localparam int MSG_BYTES = (FLIT_W - CRC_W) / 8;
  localparam int REQ_DEPTH = 8;

  typedef bit [FLIT_W-1:0] flit_t;
  typedef bit [LINE_W-1:0] beat_t;
  typedef bit [OUT_W-1:0] row_t;

  // Header
  localparam int TYPE_PAYLOAD = 1;
  localparam int TYPE_NOP = 2;
  localparam int TYPE_INIT = 3;
  localparam bit REQ_SELECTIVE = 0;
  localparam bit REQ_GO_BACK = 1;
  localparam int HDR_SEQ = 8;
  localparam int HDR_ACK = HDR_SEQ + SEQ_W;
  localparam int HDR_REQ_SEQ = HDR_ACK + SEQ_W;
  localparam int HDR_USED = HDR_REQ_SEQ + SEQ_W;

  // Counters, in register order from 0x040
  localparam int TX_PAYLOAD = 0;
  localparam int TX_NOPS = 1;
  localparam int TX_REPLAYS = 2;
  localparam int RX_DELIVERED = 3;
  localparam int RX_BAD = 4;
  localparam int RX_DUPS = 5;
  localparam int REQ_SEL = 6;
  localparam int REQ_GBN = 7;
  localparam int REQ_DROPS = 8;
  localparam int EXPIRIES = 9;
  localparam int ACK_ERRS = 10;
  localparam int STRAY_BEATS = 11;
  localparam int RX_IGNORED = 12;
  localparam int RX_DISCARDS = 13;
  localparam int PEER_RESTARTS = 14;
  localparam int NO_INIT = 15;
  localparam int NUM_COUNTERS = 16;
  localparam int COUNT_DELAY = 8;

  // Cycles from a flit's last beat to its status bit and retrain_req
  localparam int CAUSE_DELAY = 6;

  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
      "TX_PAYLOAD",
      "TX_NOPS",
      "TX_REPLAYS",
      "RX_DELIVERED",
      "RX_BAD",
      "RX_DUPS",
      "REQ_SEL",
      "REQ_GBN",
      "REQ_DROPS",
      "EXPIRIES",
      "ACK_ERRS",
      "STRAY_BEATS",
      "RX_IGNORED",
      "RX_DISCARDS",
      "PEER_RESTARTS",
      "NO_INIT"
  };

  localparam int MAX_ERROR_PRINTS = 40;
  localparam int HOLDOFF_SLACK = 0;

  // Mismatches are printed and counted here, and the test raises one $error
  // at the end, so that the closing line is always printed.
  class acf_link_log;
    static int errors = 0;
    static longint cycle = 0;

    static int max_prints = -1;

    static function void error(string msg);
      errors++;
      if (max_prints < 0 && !$value$plusargs("MAX_ERROR_PRINTS=%d", max_prints))
        max_prints = MAX_ERROR_PRINTS;
      if (errors <= max_prints) $display("ERROR [cycle %0d] %s", cycle, msg);
      else if (errors == max_prints + 1) $display("ERROR further messages suppressed");
    endfunction
  endclass

  function automatic int seq_add(int a, int b);
    return (a + b) & SEQ_MASK;
  endfunction

  function automatic int seq_sub(int a, int b);
    return (a - b) & SEQ_MASK;
  endfunction

  //--------------------------------------------------------------------
  // Flit fields
  //--------------------------------------------------------------------
  typedef struct {
    int kind;
    bit init_seen;
    bit req_valid;
    bit req_kind;
    int seq;
    int ack;
    int req_seq;
    bit spare_zero;
  } link_header_t;

  function automatic link_header_t decode_header(bit [HDR_W-1:0] raw);
    link_header_t h;
    h.kind = int'(raw[1:0]);
    h.init_seen = raw[2];
    h.req_valid = raw[3];
    h.req_kind = raw[4];
    h.seq = int'(raw[HDR_SEQ+:SEQ_W]);
    h.ack = int'(raw[HDR_ACK+:SEQ_W]);
    h.req_seq = int'(raw[HDR_REQ_SEQ+:SEQ_W]);
    h.spare_zero = (raw[7:5] == 0);
    for (int i = HDR_USED; i < HDR_W; i++) if (raw[i]) h.spare_zero = 0;
    return h;
  endfunction

  function automatic bit [HDR_W-1:0] encode_header(link_header_t h);
    bit [HDR_W-1:0] raw;
    raw = '0;
    raw[1:0] = h.kind[1:0];
    raw[2] = h.init_seen;
    raw[3] = h.req_valid;
    raw[4] = h.req_kind;
    raw[HDR_SEQ+:SEQ_W] = h.seq[SEQ_W-1:0];
    raw[HDR_ACK+:SEQ_W] = h.ack[SEQ_W-1:0];
    raw[HDR_REQ_SEQ+:SEQ_W] = h.req_seq[SEQ_W-1:0];
    return raw;
  endfunction

  function automatic link_header_t flit_header(flit_t f);
    return decode_header(f[HDR_W-1:0]);
  endfunction

  function automatic string header_str(link_header_t h);
    string kind;
    case (h.kind)
      TYPE_PAYLOAD: kind = "payload";
      TYPE_NOP: kind = "NOP";
      TYPE_INIT: kind = "INIT";
      default: kind = $sformatf("type%0d", h.kind);
    endcase
    if (h.kind == TYPE_INIT) return $sformatf("INIT seen=%0d", h.init_seen);
    if (!h.req_valid) return $sformatf("%s seq %0d ack %0d", kind, h.seq, h.ack);
    return $sformatf(
        "%s seq %0d ack %0d req %s %0d", kind, h.seq, h.ack, h.req_kind ? "gbn" : "sel", h.req_seq
    );
  endfunction

  // Payload as delivered: link fields zero
  function automatic flit_t payload_only(flit_t f);
    f[HDR_W-1:0] = '0;
    f[FLIT_W-1-:CRC_W] = '0;
    return f;
  endfunction

  //--------------------------------------------------------------------
  // CRC, byte at a time, message byte k = flit bits 8k+7:8k
  //--------------------------------------------------------------------
  class acf_link_crc;
    static bit [63:0] table_bytes[256];
    static bit built = 0;

    static function bit [63:0] mask();
      return (CRC_W == 64) ? '1 : ((64'd1 << CRC_W) - 1);
    endfunction

    static function void build();
      bit [63:0] c;
      for (int b = 0; b < 256; b++) begin
        c = 64'(b) << (CRC_W - 8);
        repeat (8) begin
          if (c[CRC_W-1]) c = ((c << 1) ^ CRC_POLY) & mask();
          else c = (c << 1) & mask();
        end
        table_bytes[b] = c;
      end
      built = 1;
    endfunction

    static function bit [63:0] bytes(byte unsigned data[]);
      bit [63:0] c;
      if (!built) build();
      c = mask();
      foreach (data[k]) begin
        int index;
        index = int'((c >> (CRC_W - 8)) & 64'hFF) ^ int'(data[k]);
        c = ((c << 8) ^ table_bytes[index]) & mask();
      end
      return c ^ mask();
    endfunction

    static function bit [63:0] flit(flit_t f);
      bit [63:0] c;
      if (!built) build();
      c = mask();
      for (int k = 0; k < MSG_BYTES; k++) begin
        int index;
        index = int'((c >> (CRC_W - 8)) & 64'hFF) ^ int'(f[8*k+:8]);
        c = ((c << 8) ^ table_bytes[index]) & mask();
      end
      return c ^ mask();
    endfunction

    static function flit_t seal(flit_t f);
      bit [63:0] c;
      c = flit(f);
      f[FLIT_W-1-:CRC_W] = c[CRC_W-1:0];
      return f;
    endfunction

    static function bit check(flit_t f);
      bit [63:0] c;
      c = flit(f);
      return f[FLIT_W-1-:CRC_W] == c[CRC_W-1:0];
    endfunction
  endclass

  function automatic flit_t make_flit(link_header_t h, flit_t body);
    flit_t f;
    f = payload_only(body);
    f[HDR_W-1:0] = encode_header(h);
    return acf_link_crc::seal(f);
  endfunction

  //--------------------------------------------------------------------
  // Counter events with their port cycles. A read sees every event at
  // least COUNT_DELAY cycles old and none newer than its first access
  // cycle, so the expected value is a range. Events whose outcome the
  // model cannot decide are kept as unsure and widen the range.
  //--------------------------------------------------------------------
  class acf_link_counters;
    typedef struct {
      longint cycle;
      bit sure;
    } count_event_t;

    count_event_t events[NUM_COUNTERS][$];
    longint base_lo[NUM_COUNTERS];
    longint base_hi[NUM_COUNTERS];
    int slack[NUM_COUNTERS];
    longint clear_first;
    longint clear_last;

    function new();
      foreach (slack[i]) slack[i] = 0;
      reset();
    endfunction

    function void reset();
      foreach (events[i]) begin
        events[i].delete();
        base_lo[i] = 0;
        base_hi[i] = 0;
      end
      clear_first = -1000;
      clear_last  = -1000;
    endfunction

    function void add(int id, longint cycle, bit sure = 1);
      count_event_t e;
      e.cycle = cycle;
      e.sure  = sure;
      if (cycle <= clear_last && cycle > clear_first - COUNT_DELAY) e.sure = 0;
      if (cycle <= clear_first - COUNT_DELAY) return;
      events[id].push_back(e);
      if (events[id].size() > 256) fold(id, cycle - 128);
    endfunction

    function void fold(int id, longint older);
      while (events[id].size() > 0 && events[id][0].cycle < older) begin
        if (events[id][0].sure) base_lo[id]++;
        base_hi[id]++;
        void'(events[id].pop_front());
      end
    endfunction

    // CLEAR write with first and second access cycles
    function void clear(longint first, longint last);
      clear_first = first;
      clear_last  = last;
      foreach (events[i]) begin
        base_lo[i] = 0;
        base_hi[i] = 0;
        while (events[i].size() > 0 && events[i][0].cycle <= first - COUNT_DELAY)
        void'(events[i].pop_front());
        for (int k = 0; k < events[i].size(); k++)
        if (events[i][k].cycle <= last) events[i][k].sure = 0;
      end
    endfunction

    function void range(int id, longint first, output longint lo, output longint hi);
      lo = base_lo[id];
      hi = base_hi[id];
      for (int k = 0; k < events[id].size(); k++) begin
        if (events[id][k].sure && events[id][k].cycle <= first - COUNT_DELAY - slack[id]) lo++;
        if (events[id][k].cycle <= first + slack[id]) hi++;
      end
    endfunction

    function longint total(int id);
      longint lo, hi;
      range(id, 64'h7FFF_FFFF_FFFF_0000, lo, hi);
      return hi;
    endfunction

  endclass

  //--------------------------------------------------------------------
  // Sticky status bit, write one to clear, kept as the port cycles of the
  // flits that set it. A flit that arrives near a clear write may or may
  // not survive it.
  //--------------------------------------------------------------------
  class acf_link_sticky;
    longint events[$];
    longint clear_first;
    longint clear_last;

    function new();
      reset();
    endfunction

    function void reset();
      events.delete();
      clear_first = -1000;
      clear_last  = -1000;
    endfunction

    function void set(longint cycle);
      events.push_back(cycle);
      while (events.size() > 2 && events[1] < cycle - 64) void'(events.pop_front());
    endfunction

    // Write of one with its first and second access cycles
    function void clear(longint first, longint last);
      clear_first = first;
      clear_last  = last;
      while (events.size() > 0 && events[0] <= first - CAUSE_DELAY - 1) void'(events.pop_front());
    endfunction

    // Set for sure once `lag` cycles have passed since a flit after the clear
    function bit sure(longint cycle, int lag);
      foreach (events[i]) if (events[i] > clear_last && events[i] <= cycle - lag) return 1;
      return 0;
    endfunction

    function bit maybe(longint cycle);
      foreach (events[i]) if (events[i] <= cycle) return 1;
      return 0;
    endfunction

    // Value of a read whose first access cycle is given: 0, 1, or -1 for
    // either
    function int state(longint first);
      if (sure(first, CAUSE_DELAY + 1)) return 1;
      if (maybe(first)) return -1;
      return 0;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Receive half: framing, check, link start, window, requests, ack.
  // With own_delivery clear, D follows the deliveries seen on the port
  // and the write gate is checked against every D the block can have had.
  //--------------------------------------------------------------------
  class acf_link_rx_model;
    string name;
    bit own_delivery;
    acf_link_counters counters;

    bit sel_en;
    int req_timeout;
    int init_holdoff;
    longint reset_end;
    int gate_lag;

    // Framing
    bit started;
    bit in_flit;
    int beats;
    flit_t buffer;
    bit poisoned;
    bit gate_written;
    bit gate_unsure;
    int d_late_now;

    // Link start
    bit init_good;
    bit up;
    longint init_cycle;
    longint up_cycle;

    // Window
    int d;
    int h;
    bit slot_valid[RX_FLITS];
    int slot_seq[RX_FLITS];
    flit_t slot_flit[RX_FLITS];
    bit claimed[RX_FLITS];
    longint released_at[RX_FLITS];
    bit requested[SEQ_NUMS];
    bit received[SEQ_NUMS];
    bit gbn_due;
    bit gbn_blocked;
    bit bad_req_due;
    int timer;

    // Recent history for checks of headers built from older state
    longint hole_end[SEQ_NUMS];
    longint front_end[SEQ_NUMS];
    int front_now;
    bit precise;
    int unsure_gates;

    // Last decision, for the transmit half and the checkers
    bit decided;
    link_header_t peer;
    bit peer_valid;
    bit decided_written;
    bit decided_in_order;
    int occupancy_peak;

    // Retrain causes of a one-end reset
    acf_link_sticky peer_restart;
    acf_link_sticky no_init;

    function new(string name, acf_link_counters counters, bit own_delivery);
      this.name = name;
      this.counters = counters;
      this.own_delivery = own_delivery;
      sel_en = 1;
      req_timeout = 512;
      init_holdoff = 1024;
      reset_end = 0;
      gate_lag = 10;
      peer_restart = new();
      no_init = new();
      reset();
    endfunction

    function void reset();
      started = 0;
      in_flit = 0;
      beats = 0;
      poisoned = 0;
      gate_written = 0;
      gate_unsure = 0;
      init_good = 0;
      up = 0;
      init_cycle = -1000;
      up_cycle = -1000;
      d = 0;
      h = 0;
      foreach (slot_valid[i]) begin
        slot_valid[i] = 0;
        slot_seq[i] = 0;
        claimed[i] = 0;
        released_at[i] = -1000;
      end
      foreach (requested[i]) begin
        requested[i] = 0;
        received[i]  = 0;
        hole_end[i]  = -1000;
        front_end[i] = -1000;
      end
      gbn_due = 0;
      gbn_blocked = 0;
      bad_req_due = 0;
      timer = 0;
      front_now = 0;
      precise = 1;
      unsure_gates = 0;
      decided = 0;
      peer_valid = 0;
      occupancy_peak = 0;
      peer_restart.reset();
      no_init.reset();
    endfunction

    function bit is_hole(int s);
      return seq_sub(s, d) < seq_sub(h, d) && !held(s);
    endfunction

    function bit held(int s);
      int slot;
      slot = s % RX_FLITS;
      return slot_valid[slot] && slot_seq[slot] == s;
    endfunction

    function int first_hole();
      for (int x = d; x != h; x = seq_add(x, 1)) if (!held(x)) return x;
      return -1;
    endfunction

    function bit hole_open();
      return first_hole() >= 0;
    endfunction

    function int front();
      int x;
      x = first_hole();
      return (x >= 0) ? x : h;
    endfunction

    function int ack();
      return seq_sub(front(), 1);
    endfunction

    // Slot taken under a given D: valid with a flit not yet delivered
    function bit slot_taken(int slot, int dd);
      return slot_valid[slot] && seq_sub(slot_seq[slot], dd) < RX_FLITS;
    endfunction

    function bit gate_at(int s, int dd, bit claim_seen);
      int slot;
      slot = s % RX_FLITS;
      return seq_sub(s, dd) < RX_FLITS && !slot_taken(slot, dd) && !claim_seen;
    endfunction

    // One line beat. d_late is the highest D the block can have had here.
    function void beat(longint cycle, bit sof, beat_t data, bit poison, int d_late);
      decided = 0;
      peer_valid = 0;
      d_late_now = d_late;
      if (sof) begin
        if (in_flit) finish(cycle, 0);
        started = 1;
        in_flit = 1;
        beats = 0;
        buffer = '0;
        poisoned = 0;
        gate(cycle, data, d_late);
      end else if (!in_flit) begin
        if (started) counters.add(STRAY_BEATS, cycle);
        return;
      end
      buffer[beats*LINE_W+:LINE_W] = data;
      poisoned |= poison;
      beats++;
      if (beats == FLIT_BEATS) finish(cycle, 1);
    endfunction

    function void gate(longint cycle, beat_t data, int d_late);
      link_header_t hdr;
      int slot;
      bit early, late, claim_late;
      hdr = decode_header(data[HDR_W-1:0]);
      slot = hdr.seq % RX_FLITS;
      gate_written = 0;
      gate_unsure = 0;
      if (hdr.kind != TYPE_PAYLOAD || !init_good) return;

      // The block may see a lower D, a claim not yet released or its first
      // INIT not yet decided, so those gates are left unsure
      claim_late = !claimed[slot] && cycle - released_at[slot] <= gate_lag;
      early = gate_at(hdr.seq, d, claimed[slot]);
      late = gate_at(hdr.seq, d_late, claimed[slot]);
      if (early != late || (early && claim_late) || cycle - init_cycle <= gate_lag)
        gate_unsure = !own_delivery;
      gate_written = early;
      if (gate_written) begin
        claimed[slot]  = 1;
        slot_seq[slot] = hdr.seq;
      end
      if (gate_unsure) begin
        if (precise && $test$plusargs("LINK_DEBUG"))
          $display(
              "%s: cycle %0d gate of seq %0d unsure (D %0d late %0d H %0d claim %0b)",
              name,
              cycle,
              hdr.seq,
              d,
              d_late,
              h,
              claim_late
          );
        precise = 0;
        unsure_gates++;
      end
    endfunction

    function void finish(longint cycle, bit complete);
      bit good;
      link_header_t hdr;
      int slot;
      in_flit = 0;
      good = complete && !poisoned && acf_link_crc::check(buffer);
      hdr = flit_header(buffer);
      decided = 1;
      decided_written = 0;
      decided_in_order = 0;

      if (gate_written) begin
        slot = hdr.seq % RX_FLITS;
        if (good) begin
          slot_valid[slot] = 1;
          slot_flit[slot]  = payload_only(buffer);
        end else begin
          released_at[slot] = cycle;
        end
        claimed[slot] = 0;
      end

      // Within the hold-off every flit is ignored. A good INIT within a
      // few cycles of its end may go either way, so the model takes it and
      // leaves its count unsure.
      if (!init_good) begin
        longint age;
        age = cycle - reset_end;
        if (good && hdr.kind == TYPE_INIT && age >= init_holdoff - HOLDOFF_SLACK) begin
          init_good  = 1;
          init_cycle = cycle;
          if (hdr.init_seen) go_up(cycle);
          if (age < init_holdoff + HOLDOFF_SLACK) counters.add(RX_IGNORED, cycle, 0);
        end else if (good) begin
          counters.add(RX_IGNORED, cycle);
          // A payload flit or NOP after the hold-off means the peer did not
          // restart with this end
          if ((hdr.kind == TYPE_PAYLOAD || hdr.kind == TYPE_NOP) && age >= init_holdoff) begin
            counters.add(NO_INIT, cycle);
            no_init.set(cycle);
          end
        end else counters.add(RX_BAD, cycle);
        return;
      end

      if (!good) begin
        counters.add(RX_BAD, cycle);
        if (up && !hole_open() && seq_sub(h, d) < RX_FLITS && !requested[h]) begin
          requested[h] = 1;
          if (sel_en) bad_req_due = 1;
          else make_gbn_due();
        end
        return;
      end

      // The peer's init_seen never falls without a reset, so one that is
      // clear after link up means the peer restarted alone
      if (hdr.kind == TYPE_INIT) begin
        if (up) begin
          counters.add(RX_IGNORED, cycle);
          if (!hdr.init_seen) begin
            counters.add(PEER_RESTARTS, cycle);
            peer_restart.set(cycle);
          end
        end else if (hdr.init_seen) go_up(cycle);
        return;
      end
      if (hdr.kind != TYPE_PAYLOAD && hdr.kind != TYPE_NOP) return;
      if (!up) go_up(cycle);

      peer = hdr;
      peer_valid = 1;
      if (hdr.kind == TYPE_PAYLOAD && seq_sub(hdr.seq, d) < RX_FLITS + TX_FLITS)
        received[hdr.seq] = 1;
      if (hdr.kind == TYPE_PAYLOAD) payload_rules(cycle, hdr.seq);
      else nop_rules(cycle, hdr.seq);
      note_front(cycle);
    endfunction

    function void go_up(longint cycle);
      up = 1;
      up_cycle = cycle;
    endfunction

    function void open_holes(longint cycle, int new_h);
      hole_end[h] = cycle;
      h = new_h;
      if (seq_sub(h, d) > occupancy_peak) occupancy_peak = seq_sub(h, d);
    endfunction

    // Outcome of a flit that was not written, or of a NOP, under a given
    // D: the new H, or -1 for a duplicate or a NOP that changes nothing.
    // Past the window the new H is D + RX_FLITS, one more than any hole.
    function int unwritten_h(int s, int dd, bit nop);
      int off, hoff;
      off  = seq_sub(s, dd);
      hoff = seq_sub(h, dd);
      if (off >= SEQ_NUMS - TX_FLITS) return -1;
      if (nop) begin
        if (off <= RX_FLITS) return (off > hoff) ? s : -1;
        return SEQ_NUMS + seq_add(dd, RX_FLITS);
      end
      if (off < hoff) return -1;
      if (off < RX_FLITS) return seq_add(s, 1);
      return SEQ_NUMS + seq_add(dd, RX_FLITS);
    endfunction

    // D may move in the block between the last beat and its decision
    function void decision_lag(int s, bit nop);
      if (own_delivery || d_late_now == d) return;
      if (unwritten_h(s, d, nop) != unwritten_h(s, d_late_now, nop)) begin
        if (precise && $test$plusargs("LINK_DEBUG"))
          $display(
              "%s: decision on seq %0d unsure (D %0d late %0d H %0d)", name, s, d, d_late_now, h
          );
        precise = 0;
        gate_unsure = 1;
      end
    endfunction

    function void payload_rules(longint cycle, int s);
      int off, hoff;
      bit sure;
      if (!gate_written) decision_lag(s, 0);
      sure = precise && !gate_unsure;
      off  = seq_sub(s, d);
      hoff = seq_sub(h, d);
      if (gate_written) begin
        decided_written = 1;
        decided_in_order = (s == d);
        hole_end[s] = cycle;
        // An unsure gate may have been refused by the block, which then
        // counts the flit as a duplicate or a discard
        if (gate_unsure) begin
          counters.add(RX_DUPS, cycle, 0);
          counters.add(RX_DISCARDS, cycle, 0);
        end
        if (off >= hoff) open_holes(cycle, seq_add(s, 1));
        return;
      end
      if (off >= SEQ_NUMS - TX_FLITS || off < hoff) begin
        counters.add(RX_DUPS, cycle, sure);
        if (!sure) counters.add(RX_DISCARDS, cycle, 0);
        return;
      end
      counters.add(RX_DISCARDS, cycle, sure);
      if (!sure) counters.add(RX_DUPS, cycle, 0);
      if ($test$plusargs("LINK_DEBUG"))
        $display(
            "%s: cycle %0d discard seq %0d (D %0d H %0d sure %0b)", name, cycle, s, d, h, sure
        );
      if (off < RX_FLITS) begin
        open_holes(cycle, seq_add(s, 1));
      end else begin
        open_holes(cycle, seq_add(d, RX_FLITS));
        make_gbn_due();
      end
    endfunction

    function void nop_rules(longint cycle, int n);
      int off, hoff;
      decision_lag(n, 1);
      off  = seq_sub(n, d);
      hoff = seq_sub(h, d);
      if (off <= RX_FLITS) begin
        if (off > hoff) open_holes(cycle, n);
      end else if (off < SEQ_NUMS - TX_FLITS) begin
        open_holes(cycle, seq_add(d, RX_FLITS));
        make_gbn_due();
      end
    endfunction

    function void make_gbn_due();
      if (gbn_blocked) return;
      gbn_due = 1;
      gbn_blocked = 1;
    endfunction

    // Front moves only at decisions; the time it left a value is kept so
    // that a header built a few cycles earlier can be matched.
    function void note_front(longint cycle);
      int f;
      f = front();
      if (f != front_now) begin
        front_end[front_now] = cycle;
        if (first_filled(f)) timer = 0;
        front_now = f;
      end
    endfunction

    function bit first_filled(int new_front);
      return seq_sub(new_front, d) > seq_sub(front_now, d);
    endfunction

    // Per cycle: re-request timer, and own delivery
    function void tick(longint cycle);
      int limit;
      limit = (req_timeout == 0) ? 1 : req_timeout;
      if (up && (hole_open() || gbn_blocked)) begin
        timer++;
        if (timer >= limit) begin
          timer = 0;
          gbn_blocked = 0;
          for (int x = d; x != h; x = seq_add(x, 1)) if (!held(x)) requested[x] = 0;
          requested[h] = 0;
        end
      end else timer = 0;
    endfunction

    function bit any_claim();
      foreach (claimed[i]) if (claimed[i]) return 1;
      return 0;
    endfunction

    function bit deliver_ready();
      return held(d);
    endfunction

    function flit_t deliver();
      int slot;
      flit_t f;
      slot = d % RX_FLITS;
      f = slot_flit[slot];
      slot_valid[slot] = 0;
      received[d] = 0;
      requested[d] = 0;
      d = seq_add(d, 1);
      return f;
    endfunction

    // Delivery seen on the port, returns 0 when the model did not hold D
    function bit observe_delivery(longint cycle);
      bit ok;
      ok = held(d);
      if (!ok) begin
        if (precise && $test$plusargs("LINK_DEBUG"))
          $display("%s: cycle %0d delivery of %0d not held", name, cycle, d);
        precise = 0;
        slot_valid[d%RX_FLITS] = 0;
        received[d] = 0;
        requested[d] = 0;
        d = seq_add(d, 1);
        if (seq_sub(h, d) > RX_FLITS) h = d;
        return 0;
      end
      void'(deliver());
      return 1;
    endfunction

    // Request for the next header, in priority order
    function void next_request(output bit valid, output bit kind, output int seq);
      valid = 0;
      kind  = REQ_SELECTIVE;
      seq   = 0;
      if (!up) return;
      if (!sel_en) begin
        for (int x = d; x != h; x = seq_add(x, 1)) begin
          if (!held(x) && !requested[x]) begin
            make_gbn_due();
            for (int y = x; y != h; y = seq_add(y, 1)) if (!held(y)) requested[y] = 1;
            break;
          end
        end
        bad_req_due = 0;
      end
      if (gbn_due) begin
        gbn_due = 0;
        valid = 1;
        kind = REQ_GO_BACK;
        seq = front();
        for (int x = d; x != h; x = seq_add(x, 1)) if (!held(x)) requested[x] = 1;
        return;
      end
      if (bad_req_due) begin
        bad_req_due = 0;
        valid = 1;
        seq = h;
        return;
      end
      for (int x = d; x != h; x = seq_add(x, 1)) begin
        if (!held(x) && !requested[x]) begin
          requested[x] = 1;
          valid = 1;
          seq = x;
          return;
        end
      end
    endfunction

    function int occupancy();
      return seq_sub(h, d);
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Selective replay queue: at most REQ_DEPTH sequence numbers in flit
  // order, one entry per flit. The checker keeps entries whose presence in
  // the block it cannot decide as optional, with the cycles at which each
  // entry was taken and last merged.
  //--------------------------------------------------------------------
  class acf_link_sel_queue;
    typedef struct {
      int seq;
      longint added;
      longint merged;
      bit optional;
    } entry_t;

    entry_t entries[$];

    function void flush();
      entries.delete();
    endfunction

    function int size();
      return entries.size();
    endfunction

    function int sure_size();
      int n;
      n = 0;
      foreach (entries[i]) if (!entries[i].optional) n++;
      return n;
    endfunction

    function int find(int s);
      foreach (entries[i]) if (entries[i].seq == s) return i;
      return -1;
    endfunction

    // Held flits keep their order against base while base moves
    function void insert(int s, int base, longint cycle, bit optional);
      entry_t e;
      e.seq = s;
      e.added = cycle;
      e.merged = -1000;
      e.optional = optional;
      for (int i = 0; i < entries.size(); i++) begin
        if (seq_sub(entries[i].seq, base) > seq_sub(s, base)) begin
          entries.insert(i, e);
          return;
        end
      end
      entries.push_back(e);
    endfunction

    // Entries no longer held after an ack
    function void drop_released(int base, int next);
      for (int i = entries.size() - 1; i >= 0; i--)
      if (seq_sub(entries[i].seq, base) >= seq_sub(next, base)) entries.delete(i);
    endfunction

    // Exact request: merged or queued returns 1, a full queue returns 0
    function bit request(int s, int base, longint cycle);
      int i;
      i = find(s);
      if (i >= 0) begin
        entries[i].merged = cycle;
        return 1;
      end
      if (entries.size() >= REQ_DEPTH) return 0;
      insert(s, base, cycle, 0);
      return 1;
    endfunction

    function bit pop(output int s);
      if (entries.size() == 0) return 0;
      s = entries[0].seq;
      void'(entries.pop_front());
      return 1;
    endfunction

    function void all_optional();
      foreach (entries[i]) entries[i].optional = 1;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Transmit half of a model end: numbering, hold, release, requests,
  // replay and timer, and the slot choice. Used by the stand-in end.
  //--------------------------------------------------------------------
  class acf_link_tx_model;
    acf_link_counters counters;
    longint now;
    flit_t held_flit[SEQ_NUMS];
    int wr_seq;
    int base;
    int next;
    int beats_in;
    flit_t building;
    acf_link_sel_queue sel_queue;
    bit gbn_run;
    int gbn_start;
    int gbn_ptr;
    int replay_timeout;
    int replay_limit;
    int timer;
    int row;
    bit retrain;

    function new(acf_link_counters counters);
      this.counters = counters;
      replay_timeout = 1024;
      replay_limit = 8;
      now = 0;
      sel_queue = new();
      reset();
    endfunction

    function void reset();
      wr_seq = 0;
      base = 0;
      next = 0;
      beats_in = 0;
      building = '0;
      sel_queue.flush();
      gbn_run = 0;
      gbn_start = 0;
      gbn_ptr = 0;
      timer = 0;
      row = 0;
      retrain = 0;
    endfunction

    function bit ready();
      return seq_sub(wr_seq, base) < TX_FLITS;
    endfunction

    function void take_beat(beat_t data);
      building[beats_in*LINE_W+:LINE_W] = data;
      beats_in++;
      if (beats_in == FLIT_BEATS) begin
        held_flit[wr_seq] = payload_only(building);
        wr_seq = seq_add(wr_seq, 1);
        beats_in = 0;
      end
    endfunction

    function bit is_held_sent(int s);
      return seq_sub(s, base) < seq_sub(next, base);
    endfunction

    function void peer_header(link_header_t hdr);
      int a;
      a = hdr.ack;
      if (seq_sub(a, seq_sub(base, 1)) <= seq_sub(next, base)) begin
        if (a != seq_sub(base, 1)) begin
          base  = seq_add(a, 1);
          timer = 0;
          row   = 0;
          sel_queue.drop_released(base, next);
        end
      end else counters.add(ACK_ERRS, now);
      if (!hdr.req_valid) return;
      if (!is_held_sent(hdr.req_seq)) begin
        counters.add(REQ_DROPS, now);
        return;
      end
      if (hdr.req_kind == REQ_SELECTIVE) begin
        if (!sel_queue.request(hdr.req_seq, base, now)) counters.add(REQ_DROPS, now);
      end else begin
        if (gbn_run && gbn_start == hdr.req_seq) return;
        sel_queue.flush();
        gbn_run   = 1;
        gbn_start = hdr.req_seq;
        gbn_ptr   = hdr.req_seq;
      end
    endfunction

    function void tick();
      int limit;
      limit = (replay_timeout == 0) ? 1 : replay_timeout;
      if (next == base) begin
        timer = 0;
        return;
      end
      timer++;
      if (timer >= limit) begin
        timer = 0;
        counters.add(EXPIRIES, now);
        sel_queue.flush();
        gbn_run   = 1;
        gbn_start = base;
        gbn_ptr   = base;
        row++;
        if (row >= ((replay_limit == 0) ? 1 : replay_limit)) retrain = 1;
      end
    endfunction

    // Slot choice: 0 NOP, 1 new or replayed payload
    function bit choose(output int seq, output bit replay);
      replay = 1;
      if (sel_queue.pop(seq)) return 1;
      if (gbn_run) begin
        if (!is_held_sent(gbn_ptr)) gbn_ptr = base;
        if (gbn_ptr == next) gbn_run = 0;
        else begin
          seq = gbn_ptr;
          gbn_ptr = seq_add(gbn_ptr, 1);
          if (gbn_ptr == next) gbn_run = 0;
          return 1;
        end
      end
      replay = 0;
      if (next != wr_seq) begin
        seq  = next;
        next = seq_add(next, 1);
        return 1;
      end
      seq = next;
      return 0;
    endfunction
  endclass

endpackage
