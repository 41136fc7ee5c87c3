// Link testbench: traffic, channel, monitors, checkers and APB

`include "acf_link_tb_defs.svh"

package acf_link_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_PARAMS = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_REPLAY_TIMEOUT = 12'h010;
  localparam bit [11:0] REG_REPLAY_LIMIT = 12'h014;
  localparam bit [11:0] REG_REQ_TIMEOUT = 12'h018;
  localparam bit [11:0] REG_INIT_HOLDOFF = 12'h01C;
  localparam bit [11:0] REG_COUNTERS = 12'h040;
  localparam bit [31:0] ID_VALUE = 32'hACF1_0100;

  // STATUS bits
  localparam bit [31:0] STATUS_RETRAIN = 32'h1;
  localparam bit [31:0] STATUS_LINK_UP = 32'h2;
  localparam bit [31:0] STATUS_PEER_RESTART = 32'h4;
  localparam bit [31:0] STATUS_NO_INIT = 32'h8;

  // Checker timing. Records are checked PROCESS_LAG cycles late, so that
  // deliveries and first sends a few cycles ahead are already known.
  localparam int PROCESS_LAG = 64;
  localparam int HEADER_AGE = 24;
  localparam int NEXT_LOOKAHEAD = 56;
  localparam int D_HISTORY = 256;
  localparam int DELIVERY_LOOKAHEAD = 10;
  localparam int TIMER_SLACK = 16;

  // A peer request reaches the transmit half at most REQ_LAG cycles after
  // its header's last beat, and a slot is picked at most PICK_WINDOW cycles
  // after the last line beat taken
  localparam int REQ_LAG = 8;
  localparam int PICK_WINDOW = 2 * FLIT_BEATS + 8;

  // Ends and traffic
  localparam int END_A = 0;
  localparam int END_B = 1;
  localparam int TRAFFIC_OFF = 0;
  localparam int TRAFFIC_SATURATED = 1;
  localparam int TRAFFIC_BURSTY = 2;

  // Line ready patterns
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_PERIODIC = 2;
  localparam int READY_STALLS = 3;
  localparam int READY_NEVER = 4;

  // Channel faults
  localparam int FAULT_NONE = 0;
  localparam int FAULT_FLIP = 1;
  localparam int FAULT_POISON = 2;
  localparam int FAULT_CUT = 3;
  localparam int FAULT_FORGE = 4;
  localparam int FAULT_STRETCH = 5;
  localparam int FAULT_DROP = 6;

  // Aims of targeted corruption
  localparam int AIM_ACK = 1;
  localparam int AIM_REQ = 2;
  localparam int AIM_REPLAY = 4;
  localparam int AIM_NOP = 8;
  localparam int AIM_INIT = 16;

  function automatic string end_name(int e);
    return (e == END_A) ? "A" : "B";
  endfunction

  // Seeded generator for bulk draws
  class acf_link_rng;
    longint unsigned state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'h0F1E_2D3C_4B5A_6978;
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

    function bit chance_ppm(int ppm);
      return (next() % 1_000_000) < ppm;
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction

    function beat_t beat();
      beat_t b;
      for (int i = 0; i < LINE_W; i += 32) b[i+:32] = next();
      return b;
    endfunction
  endclass

  // Value histogram for the measurements
  class acf_link_histogram;
    string name;
    int counts[int];
    int total;
    int minimum;
    int maximum;

    function new(string name);
      this.name = name;
      clear();
    endfunction

    function void clear();
      counts.delete();
      total   = 0;
      minimum = 0;
      maximum = 0;
    endfunction

    function void add(int value);
      if (total == 0 || value < minimum) minimum = value;
      if (total == 0 || value > maximum) maximum = value;
      if (counts.exists(value)) counts[value]++;
      else counts[value] = 1;
      total++;
    endfunction

    function void print();
      string line;
      line = "";
      foreach (counts[v]) line = {line, $sformatf(" %0d:%0d", v, counts[v])};
      $display("%s: %0d samples, min %0d, max %0d, cycles:count%s", name, total, minimum, maximum,
               line);
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Directed faults. A test hands the channel a hook that picks the fate
  // of each flit from its clean contents.
  //--------------------------------------------------------------------
  class acf_link_fault_hook;
    // Returns a FAULT_ kind. For FAULT_FORGE the hook edits the flit and the
    // channel seals it with a new CRC. For FAULT_STRETCH, gap is the idle
    // time put after beat 0. FAULT_DROP keeps the flit off the line.
    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      return FAULT_NONE;
    endfunction
  endclass

  // One directed fault: which flits it matches, how often, and what it does
  class acf_link_rule;
    int kind;
    int seq_lo;
    int seq_hi;
    int copies;
    int seen;
    int times;
    int action;
    int gap;
    int set_ack;
    int set_req_kind;
    int set_req_seq;
    longint not_before;

    function new(int action, int kind = 0, int seq_lo = -1, int seq_hi = -1, int copies = -1,
                 int times = -1);
      this.action = action;
      this.kind = kind;
      this.seq_lo = seq_lo;
      this.seq_hi = (seq_hi < 0) ? seq_lo : seq_hi;
      this.copies = copies;
      this.times = times;
      seen = -1;
      gap = 0;
      set_ack = -1;
      set_req_kind = -1;
      set_req_seq = 0;
      not_before = 0;
    endfunction

    function bit applies(longint cycle, link_header_t hdr, int copy);
      if (times == 0 || cycle < not_before) return 0;
      if (kind != 0 && hdr.kind != kind) return 0;
      if (seq_lo >= 0 && (hdr.kind != TYPE_PAYLOAD || seq_sub(
              hdr.seq, seq_lo
          ) > seq_sub(
              seq_hi, seq_lo
          )))
        return 0;
      if (copies >= 0 && (copy > 30 || !copies[copy])) return 0;
      if (seen >= 0 && (hdr.kind != TYPE_INIT || hdr.init_seen != seen)) return 0;
      return 1;
    endfunction
  endclass

  function automatic acf_link_rule make_rule(int action, int kind = 0, int seq_lo = -1,
                                             int seq_hi = -1, int copies = -1, int times = -1);
    acf_link_rule rule;
    rule = new(action, kind, seq_lo, seq_hi, copies, times);
    return rule;
  endfunction

  class acf_link_rule_hook extends acf_link_fault_hook;
    acf_link_rule rules[$];

    function acf_link_rule add(acf_link_rule rule);
      rules.push_back(rule);
      return rule;
    endfunction

    virtual function int fate(longint cycle, ref flit_t f, input link_header_t hdr, input int copy,
                              ref int gap);
      foreach (rules[i]) begin
        acf_link_rule rule;
        rule = rules[i];
        if (!rule.applies(cycle, hdr, copy)) continue;
        if (rule.times > 0) rule.times--;
        gap = rule.gap;
        if (rule.action == FAULT_FORGE) begin
          if (rule.set_ack >= 0) hdr.ack = rule.set_ack;
          if (rule.set_req_kind >= 0) begin
            hdr.req_valid = 1;
            hdr.req_kind  = rule.set_req_kind[0];
            hdr.req_seq   = rule.set_req_seq;
          end
          f[HDR_W-1:0] = encode_header(hdr);
        end
        return rule.action;
      end
      return FAULT_NONE;
    endfunction
  endclass

  typedef struct {
    beat_t data;
    bit sof;
    bit poison;
    longint due;
  } line_beat_t;

  //--------------------------------------------------------------------
  // One direction of the line: ready pattern on the sender, fixed delay,
  // corruption and stray beats. What is in flight survives resets.
  //--------------------------------------------------------------------
  class acf_link_channel;
    string name;
    virtual acf_link_end_if src;
    virtual acf_link_end_if dst;
    acf_link_rng rng;
    acf_link_fault_hook hook;

    int delay;
    int ready_mode;
    int ready_percent;
    int ready_period;
    int stall_ppm;
    int stall_max;
    int stall_left;
    int ready_count;
    bit ready_now;

    int flip_ppm;
    int poison_ppm;
    int cut_ppm;
    int stray_ppm;
    int burst_ppm;
    int burst_len;
    int burst_left;
    int aim_mask;
    int aim_ppm;
    bit all_bad;

    line_beat_t line[$];
    flit_t building;
    int building_beats;
    longint building_cycle[FLIT_BEATS];
    int seen_copies[int];
    int last_ack;
    longint last_fault_cycle;

    int flits;
    int faults;
    int fault_kinds[7];

    function new(string name, virtual acf_link_end_if src, virtual acf_link_end_if dst,
                 acf_link_rng rng);
      this.name = name;
      this.src = src;
      this.dst = dst;
      this.rng = rng;
      hook = null;
      delay = 40;
      ready_mode = READY_ALWAYS;
      ready_percent = 100;
      ready_period = 17;
      stall_ppm = 0;
      stall_max = 0;
      stall_left = 0;
      ready_count = 0;
      ready_now = 1;
      clear_faults();
      building_beats = 0;
      last_ack = -1;
      last_fault_cycle = -1;
      flits = 0;
      faults = 0;
      foreach (fault_kinds[i]) fault_kinds[i] = 0;
    endfunction

    function void clear_faults();
      flip_ppm = 0;
      poison_ppm = 0;
      cut_ppm = 0;
      stray_ppm = 0;
      burst_ppm = 0;
      burst_len = 0;
      burst_left = 0;
      aim_mask = 0;
      aim_ppm = 0;
      all_bad = 0;
    endfunction

    // Independent bad flits at a rate, split over the three kinds
    function void set_error_rate(int ppm);
      flip_ppm = ppm / 2;
      poison_ppm = ppm / 4;
      cut_ppm = ppm - flip_ppm - poison_ppm;
    endfunction

    function void new_epoch();
      seen_copies.delete();
      last_ack = -1;
    endfunction

    function bit draw_ready();
      case (ready_mode)
        READY_ALWAYS: return 1;
        READY_RANDOM: return rng.chance(ready_percent);
        READY_PERIODIC: begin
          ready_count = (ready_count + 1) % ready_period;
          return ready_count != 0;
        end
        READY_STALLS: begin
          if (stall_left > 0) begin
            stall_left--;
            return 0;
          end
          if (rng.chance_ppm(stall_ppm)) begin
            stall_left = rng.range(1, stall_max) - 1;
            return 0;
          end
          return 1;
        end
        default: return 0;
      endcase
    endfunction

    // Negedge: ready for the sender, next beat for the receiver
    function void drive(longint cycle);
      ready_now = draw_ready();
      src.line_tx_ready = ready_now;
      if (line.size() > 0 && line[0].due <= cycle) begin
        line_beat_t b;
        b = line.pop_front();
        dst.line_rx_valid = 1;
        dst.line_rx_sof = b.sof;
        dst.line_rx_data = b.data;
        dst.line_rx_poison = b.poison;
      end else begin
        dst.line_rx_valid = 0;
        dst.line_rx_sof = rng.chance(50);
        dst.line_rx_data = rng.beat();
        dst.line_rx_poison = rng.chance(50);
      end
    endfunction

    // Posedge: beat taken from the sender
    function void sample (longint cycle);
      if (src.rst_n !== 1'b1) begin
        building_beats = 0;
        new_epoch();
        return;
      end
      if (!(src.line_tx_valid === 1'b1 && ready_now)) return;
      if (src.line_tx_sof) building_beats = 0;
      if (building_beats >= FLIT_BEATS) return;
      building[building_beats*LINE_W+:LINE_W] = src.line_tx_data;
      building_cycle[building_beats] = cycle;
      building_beats++;
      if (building_beats == FLIT_BEATS) begin
        send_flit(cycle);
        building_beats = 0;
      end
    endfunction

    function int draw_kind();
      int pick;
      pick = rng.range(0, 3);
      if (pick == 0) return FAULT_POISON;
      if (pick == 1) return FAULT_CUT;
      return FAULT_FLIP;
    endfunction

    function bit aimed(link_header_t hdr, int copy);
      if ((aim_mask & AIM_ACK) && hdr.kind != TYPE_INIT && hdr.ack != last_ack) return 1;
      if ((aim_mask & AIM_REQ) && hdr.kind != TYPE_INIT && hdr.req_valid) return 1;
      if ((aim_mask & AIM_REPLAY) && hdr.kind == TYPE_PAYLOAD && copy > 0) return 1;
      if ((aim_mask & AIM_NOP) && hdr.kind == TYPE_NOP) return 1;
      if ((aim_mask & AIM_INIT) && hdr.kind == TYPE_INIT) return 1;
      return 0;
    endfunction

    function void send_flit(longint cycle);
      flit_t f;
      link_header_t hdr;
      int copy, kind, gap, keep;
      f = building;
      hdr = flit_header(f);
      copy = 0;
      // Copies are counted per sequence number; the number half the space
      // away is stale, so its count starts over
      if (hdr.kind == TYPE_PAYLOAD) begin
        if (seen_copies.exists(hdr.seq)) copy = seen_copies[hdr.seq];
        seen_copies[hdr.seq] = copy + 1;
        seen_copies.delete(seq_add(hdr.seq, SEQ_NUMS / 2));
      end
      flits++;

      kind = FAULT_NONE;
      gap  = 0;
      if (hook != null) kind = hook.fate(cycle, f, hdr, copy, gap);
      if (kind == FAULT_NONE) begin
        if (all_bad) kind = draw_kind();
        else if (burst_left > 0) begin
          burst_left--;
          kind = draw_kind();
        end else if (burst_ppm > 0 && rng.chance_ppm(burst_ppm)) begin
          burst_left = burst_len - 1;
          kind = draw_kind();
        end else if (aim_mask != 0 && aimed(hdr, copy) && rng.chance_ppm(aim_ppm)) begin
          kind = draw_kind();
        end else if (rng.chance_ppm(flip_ppm)) kind = FAULT_FLIP;
        else if (rng.chance_ppm(poison_ppm)) kind = FAULT_POISON;
        else if (rng.chance_ppm(cut_ppm)) kind = FAULT_CUT;
      end
      if (hdr.kind != TYPE_INIT) last_ack = hdr.ack;

      keep = FLIT_BEATS;
      case (kind)
        FAULT_FLIP: f[rng.range(0, FLIT_W-1)] ^= 1'b1;
        FAULT_CUT: keep = rng.range(1, FLIT_BEATS - 1);
        FAULT_FORGE: f = acf_link_crc::seal(f);
        default: ;
      endcase
      if (kind != FAULT_NONE && kind != FAULT_FORGE && kind != FAULT_STRETCH) begin
        faults++;
        last_fault_cycle = cycle;
      end
      fault_kinds[kind]++;
      if (kind == FAULT_DROP) return;

      begin
        int poison_beat;
        longint shift;
        poison_beat = (kind == FAULT_POISON) ? rng.range(0, FLIT_BEATS - 1) : -1;
        shift = 0;
        for (int b = 0; b < keep; b++) begin
          line_beat_t lb;
          if (b == 1 && kind == FAULT_STRETCH) shift = gap;
          lb.data = f[b*LINE_W+:LINE_W];
          lb.sof = (b == 0);
          lb.poison = (b == poison_beat);
          lb.due = building_cycle[b] + delay + shift;
          line.push_back(lb);
        end
      end
      if (stray_ppm > 0 && rng.chance_ppm(stray_ppm)) stray(rng.range(1, 3));
    endfunction

    // Beats without SOF between flits
    function void stray(int beats);
      repeat (beats) begin
        line_beat_t lb;
        lb.data = rng.beat();
        lb.sof = 0;
        lb.poison = rng.chance(20);
        lb.due = 0;
        line.push_back(lb);
      end
    endfunction

    // A whole extra flit after what is queued, sealed with a good CRC
    function void inject(flit_t f, bit seal = 1);
      if (seal) f = acf_link_crc::seal(f);
      for (int b = 0; b < FLIT_BEATS; b++) begin
        line_beat_t lb;
        lb.data = f[b*LINE_W+:LINE_W];
        lb.sof = (b == 0);
        lb.poison = 0;
        lb.due = 0;
        line.push_back(lb);
      end
    endfunction

    // One beat due at a given cycle, after what is queued
    function void put_beat(beat_t data, bit sof, bit poison, longint due);
      line_beat_t lb;
      lb.data = data;
      lb.sof = sof;
      lb.poison = poison;
      lb.due = due;
      line.push_back(lb);
    endfunction

    function bit empty();
      return line.size() == 0;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Protocol layer of one end: offers beats with valid
  //--------------------------------------------------------------------
  class acf_link_traffic;
    virtual acf_link_end_if vif;
    acf_link_rng rng;
    int mode;
    int flits_left;
    int on_max;
    int off_min;
    int off_max;
    int phase_left;
    bit phase_on;
    int drop_percent;
    beat_t data;
    bit valid;
    int beat_in_flit;
    longint beats_taken;

    function new(virtual acf_link_end_if vif, acf_link_rng rng);
      this.vif = vif;
      this.rng = rng;
      mode = TRAFFIC_OFF;
      flits_left = -1;
      on_max = 40;
      off_min = 1;
      off_max = 60;
      phase_left = 0;
      phase_on = 1;
      drop_percent = 0;
      data = rng.beat();
      valid = 0;
      beat_in_flit = 0;
      beats_taken = 0;
    endfunction

    function void start(int mode, int flits = -1);
      this.mode  = mode;
      flits_left = flits;
    endfunction

    function void stop();
      mode = TRAFFIC_OFF;
    endfunction

    // Stops at the next flit boundary
    function bit idle();
      return mode == TRAFFIC_OFF && beat_in_flit == 0;
    endfunction

    function void drive();
      bit want;
      if (mode == TRAFFIC_OFF) want = (beat_in_flit != 0);
      else if (flits_left == 0 && beat_in_flit == 0) begin
        mode = TRAFFIC_OFF;
        want = 0;
      end else if (mode == TRAFFIC_BURSTY && beat_in_flit == 0) begin
        if (phase_left <= 0) begin
          phase_on   = !phase_on;
          phase_left = phase_on ? rng.range(1, on_max) : rng.range(off_min, off_max);
        end
        phase_left--;
        want = phase_on;
      end else want = 1;
      if (want && drop_percent > 0 && rng.chance(drop_percent)) want = 0;
      valid = want;
      vif.tx_in_valid = want;
      vif.tx_in_data = data;
    endfunction

    function void sample ();
      if (vif.rst_n !== 1'b1) begin
        beat_in_flit = 0;
        return;
      end
      if (vif.tx_in_valid === 1'b1 && vif.tx_in_ready === 1'b1) begin
        beats_taken++;
        beat_in_flit = (beat_in_flit + 1) % FLIT_BEATS;
        if (beat_in_flit == 0 && flits_left > 0) flits_left--;
        data = rng.beat();
      end
    endfunction
  endclass

  //--------------------------------------------------------------------
  // APB4 master with idle cycles between accesses
  //--------------------------------------------------------------------
  class acf_link_apb;
    virtual acf_link_end_if vif;
    acf_link_rng rng;
    int max_idle;

    function new(virtual acf_link_end_if vif, acf_link_rng rng);
      this.vif = vif;
      this.rng = rng;
      max_idle = 3;
    endfunction

    function void release_bus();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.pprot = 0;
      vif.pstrb = 0;
    endfunction

    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit slverr);
      int waits;
      repeat (rng.range(0, max_idle)) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : rng.next();
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'(rng.range(0, 7));
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > 16) begin
          acf_link_log::error($sformatf("APB access to 0x%03h never completed", addr));
          break;
        end
      end
      if (waits != 1)
        acf_link_log::error($sformatf(
                            "APB access to 0x%03h took %0d wait states, expected 1", addr, waits));
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      release_bus();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit slverr;
      access (1, addr, data, strb, rdata, slverr);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      access (0, addr, '0, 4'h0, data, slverr);
    endtask
  endclass

  //--------------------------------------------------------------------
  // Port values of one end in one cycle
  //--------------------------------------------------------------------
  typedef struct {
    longint cycle;
    bit in_reset;
    bit in_taken;
    beat_t in_data;
    bit in_ready;
    bit rx_valid;
    bit rx_sof;
    bit rx_poison;
    beat_t rx_data;
    bit tx_valid;
    bit tx_taken;
    bit tx_sof;
    bit tx_present;
    beat_t tx_data;
    bit out_valid;
    bit out_sof;
    row_t out_data;
    bit apb_done;
    bit apb_write;
    bit [11:0] apb_addr;
    bit [31:0] apb_wdata;
    bit [3:0] apb_strb;
    bit [31:0] apb_rdata;
    bit apb_slverr;
    bit link_up;
    bit retrain;
  } port_record_t;

  // Expected flit on one direction
  typedef struct {
    flit_t payload;
    int seq;
    bit optional;
    longint offered;
  } expected_flit_t;

  //--------------------------------------------------------------------
  // In-order, exactly-once delivery of one direction
  //--------------------------------------------------------------------
  class acf_link_stream;
    string name;
    expected_flit_t queue[$];
    bit dead;
    longint offered;
    longint delivered;
    longint lost;
    longint last_delivery;

    function new(string name);
      this.name = name;
      dead = 0;
      offered = 0;
      delivered = 0;
      lost = 0;
      last_delivery = 0;
    endfunction

    function void offer(flit_t payload, int seq, longint cycle);
      expected_flit_t e;
      offered++;
      if (dead) begin
        lost++;
        return;
      end
      e.payload = payload;
      e.seq = seq;
      e.optional = 0;
      e.offered = cycle;
      queue.push_back(e);
    endfunction

    function void take(flit_t flit, longint cycle, output int seq);
      seq = -1;
      if (flit[HDR_W-1:0] != 0 || flit[FLIT_W-1-:CRC_W] != 0)
        acf_link_log::error($sformatf("%s: delivered flit with link fields not zero", name));
      if (queue.size() == 0) begin
        acf_link_log::error($sformatf("%s: delivered a flit that was never offered", name));
        return;
      end
      if (payload_only(flit) != queue[0].payload) begin
        int match;
        match = -1;
        foreach (queue[i]) if (queue[i].payload == payload_only(flit)) match = i;
        if (match < 0)
          acf_link_log::error(
              $sformatf(
              "%s: delivered flit matches nothing offered, expected seq %0d", name, queue[0].seq));
        else
          acf_link_log::error($sformatf(
                              "%s: delivered seq %0d out of order, expected seq %0d",
                              name,
                              queue[match].seq,
                              queue[0].seq
                              ));
        return;
      end
      seq = queue[0].seq;
      void'(queue.pop_front());
      delivered++;
      last_delivery = cycle;
    endfunction

    // Sender reset: what is queued may still arrive in part
    function void sender_reset();
      foreach (queue[i]) queue[i].optional = 1;
      dead = 0;
    endfunction

    // Receiver reset: nothing queued can arrive, nor anything more from a
    // sender that keeps running on its old numbers
    function void receiver_reset(bit sender_up);
      lost += queue.size();
      if (sender_up) begin
        queue.delete();
        dead = 1;
      end else begin
        while (queue.size() > 0 && queue[0].optional) void'(queue.pop_front());
        for (int i = queue.size() - 1; i >= 0; i--) if (queue[i].optional) queue.delete(i);
      end
    endfunction

    function int pending();
      int n;
      n = 0;
      foreach (queue[i]) if (!queue[i].optional) n++;
      return n;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Checks of one end against the model, from its port records
  //--------------------------------------------------------------------
  class acf_link_end_check;
    string name;
    int index;
    acf_link_counters counters;
    acf_link_rx_model rx;
    acf_link_stream to_peer;
    acf_link_stream from_peer;

    // Registers as written
    bit sel_en;
    longint sel_en_changed;
    int replay_timeout;
    int replay_limit;
    int req_timeout;
    int init_holdoff;
    bit after_reset;
    bit retrain_expected;
    longint retrain_due;

    // Transmit side as seen on the ports
    flit_t offered[SEQ_NUMS];
    longint offer_cycle[SEQ_NUMS];
    longint released_at[SEQ_NUMS];
    int wr_seq;
    int base;
    int next;
    int in_beats;
    flit_t in_flit;
    int tx_beats;
    flit_t tx_flit;
    longint tx_present_cycle;
    longint prev_present_cycle;
    longint prev_prev_present;
    longint tx_beat0_cycle;
    int d_history[D_HISTORY];
    bit tx_first_send;
    acf_link_sel_queue sel_queue;
    longint queue_unsure_at;
    longint last_taken;
    int sel_merges;
    bit gbn_on;
    int gbn_from;
    longint gbn_cycle;
    longint retrain_rise;
    longint retrain_rose_at;
    bit cause_missed;
    longint cycle_now;
    int row_peak;
    int timer;
    int row;
    int row_max;
    longint ack_moves[$];
    longint expiries[$];
    bit link_up_seen[4];
    bit retrain_seen[4];

    // Receive side
    bit retrain_seen_before;
    longint deliver_cycle;
    int deliver_seq;
    int out_transfers;
    row_t out_rows[FLIT_BEATS/2];
    longint in_order_last[SEQ_NUMS];

    // Figures
    longint sent_payload;
    longint sent_replays;
    longint sent_nops;
    longint sent_inits;
    int tx_peak;
    acf_link_histogram tx_latency;
    acf_link_histogram rx_latency;
    acf_link_histogram round_trip;
    int phase_worst[FLIT_BEATS];
    int phase_samples[FLIT_BEATS];
    longint prev_beat0;
    longint prev_end;
    bit prev_payload;
    bit measure_latency;
    longint last_in_cycle[SEQ_NUMS];
    longint first_sent_at[SEQ_NUMS];
    longint delivered_at[SEQ_NUMS];
    int sel_requests[SEQ_NUMS];
    int gbn_requests;
    longint meas_from;
    longint meas_to;
    longint meas_cycles;
    longint meas_slots;
    longint meas_new;
    longint meas_replays;
    longint meas_nops;
    longint meas_in_beats;
    longint meas_delivered;
    int reads_checked;
    int headers_checked;

    function new(string name, int index);
      this.name = name;
      this.index = index;
      counters = new();
      counters.slack[EXPIRIES] = TIMER_SLACK;
      rx = new(name, counters, 0);
      tx_latency = new({name, " line latency"});
      rx_latency = new({name, " delivery latency"});
      round_trip = new({name, " round trip"});
      measure_latency = 0;
      reads_checked = 0;
      headers_checked = 0;
      sel_queue = new();
      reset();
    endfunction

    function void reset();
      rx.reset();
      counters.reset();
      sel_en = 1;
      sel_en_changed = -1000;
      replay_timeout = 1024;
      replay_limit = 8;
      req_timeout = 512;
      init_holdoff = 1024;
      after_reset = 1;
      retrain_expected = 0;
      retrain_due = 0;
      rx.sel_en = 1;
      rx.req_timeout = 512;
      rx.init_holdoff = 1024;
      wr_seq = 0;
      base = 0;
      next = 0;
      in_beats = 0;
      tx_beats = 0;
      tx_first_send = 0;
      sel_queue.flush();
      queue_unsure_at = -1000;
      last_taken = -1000;
      sel_merges = 0;
      gbn_on = 0;
      gbn_from = 0;
      gbn_cycle = -1000;
      retrain_rise = -1;
      retrain_rose_at = -1;
      cause_missed = 0;
      row_peak = 0;
      timer = 0;
      row = 0;
      row_max = 0;
      ack_moves.delete();
      expiries.delete();
      out_transfers = 0;
      retrain_seen_before = 0;
      foreach (link_up_seen[i]) begin
        link_up_seen[i] = 0;
        retrain_seen[i] = 0;
      end
      gbn_requests = 0;
      measure_window(-1, -1);
      foreach (released_at[i]) begin
        first_sent_at[i] = -1;
        delivered_at[i] = -1;
        sel_requests[i] = 0;
        released_at[i] = -1000;
        in_order_last[i] = -1;
        last_in_cycle[i] = -1;
      end
      foreach (phase_worst[i]) begin
        phase_worst[i]   = 0;
        phase_samples[i] = 0;
      end
      tx_present_cycle   = -1000;
      prev_present_cycle = -1000;
      prev_prev_present  = -1000;
      foreach (d_history[i]) d_history[i] = 0;
      prev_beat0 = -1000;
      prev_end = -1000;
      prev_payload = 0;
      sent_payload = 0;
      sent_replays = 0;
      sent_nops = 0;
      sent_inits = 0;
      tx_peak = 0;
    endfunction

    function void error(string msg);
      acf_link_log::error({name, ": ", msg});
    endfunction

    // Port figures counted between two cycles
    function void measure_window(longint from, longint to);
      meas_from = from;
      meas_to = to;
      meas_cycles = 0;
      meas_slots = 0;
      meas_new = 0;
      meas_replays = 0;
      meas_nops = 0;
      meas_in_beats = 0;
      meas_delivered = 0;
    endfunction

    function void measure(port_record_t r);
      link_header_t hdr;
      if (r.cycle < meas_from || r.cycle > meas_to) return;
      meas_cycles++;
      if (r.in_taken) meas_in_beats++;
      if (r.out_valid && r.out_sof) meas_delivered++;
      if (!(r.tx_taken && r.tx_sof)) return;
      meas_slots++;
      hdr = decode_header(r.tx_data[HDR_W-1:0]);
      if (hdr.kind != TYPE_PAYLOAD) meas_nops++;
      else if (tx_first_send) meas_new++;
      else meas_replays++;
    endfunction

    // Flits sent for the first time by the end of a record, looking ahead
    function int next_after(port_record_t future[$], int ahead);
      int n;
      n = next;
      for (int i = 0; i < ahead && i < future.size(); i++) begin
        if (future[i].tx_present) begin
          link_header_t hdr;
          hdr = decode_header(future[i].tx_data[HDR_W-1:0]);
          if (hdr.kind == TYPE_PAYLOAD && hdr.seq == n) n = seq_add(n, 1);
        end
      end
      return n;
    endfunction

    function int deliveries_after(port_record_t future[$], int ahead);
      int n;
      n = 0;
      for (int i = 0; i < ahead && i < future.size(); i++)
      if (future[i].out_valid && future[i].out_sof) n++;
      return n;
    endfunction

    // One cycle of this end. future holds the records after it.
    function void process(port_record_t r, port_record_t future[$]);
      acf_link_log::cycle = r.cycle;
      cycle_now = r.cycle;
      if (r.in_reset) return;
      if (after_reset) begin
        rx.reset_end = r.cycle;
        after_reset  = 0;
      end
      protocol_in(r);
      line_in(r, future);
      line_out(r);
      protocol_out(r);
      tick(r);
      measure(r);
      for (int i = 3; i > 0; i--) begin
        link_up_seen[i] = link_up_seen[i-1];
        retrain_seen[i] = retrain_seen[i-1];
      end
      link_up_seen[0] = r.link_up;
      retrain_seen[0] = r.retrain;
      if (r.apb_done) apb(r, future);
      // The block may expire a few cycles before the model, so a rise
      // from the replay limit is judged TIMER_SLACK cycles later. A rise
      // after a flit that sets a cause bit needs no expiries.
      if (r.retrain && !retrain_seen_before) retrain_rose_at = r.cycle;
      if (r.retrain && !retrain_seen_before && !cause_maybe(r.cycle)) begin
        retrain_rise = r.cycle;
        row_peak = row_max;
      end
      if (!r.retrain && !cause_missed && cause_sure(r.cycle)) begin
        error($sformatf(
              "retrain_req low more than %0d cycles after a flit that set %s",
              CAUSE_DELAY,
              rx.peer_restart.sure(
                  r.cycle, CAUSE_DELAY
              ) ? "PEER_RESTART" : "NO_INIT"
              ));
        cause_missed = 1;
      end
      if (row_max > row_peak) row_peak = row_max;
      if (retrain_rise >= 0 && r.cycle >= retrain_rise + TIMER_SLACK) begin
        if (row_peak < ((replay_limit == 0) ? 1 : replay_limit))
          error(
              $sformatf(
              "retrain_req rose at %0d after at most %0d expiries in a row", retrain_rise, row_peak
              ));
        retrain_rise = -1;
      end
      retrain_seen_before = r.retrain;
      if (retrain_expected && !r.retrain && r.cycle > retrain_due) begin
        error("retrain_req not raised after REPLAY_LIMIT expiries in a row");
        retrain_expected = 0;
      end
      if (r.link_up && !rx.up) error("link_up high before a good INIT handshake");
      if (rx.up && !r.link_up && r.cycle - rx.up_cycle > HEADER_AGE)
        error("link_up still low after the end came up");
    endfunction

    function bit cause_maybe(longint cycle);
      return rx.peer_restart.maybe(cycle) || rx.no_init.maybe(cycle);
    endfunction

    function bit cause_sure(longint cycle);
      return rx.peer_restart.sure(cycle, CAUSE_DELAY) || rx.no_init.sure(cycle, CAUSE_DELAY);
    endfunction

    function void protocol_in(port_record_t r);
      if (!r.in_taken) return;
      if (seq_sub(wr_seq, base) >= TX_FLITS)
        error($sformatf("protocol beat taken with %0d flits held", seq_sub(wr_seq, base)));
      in_flit[in_beats*LINE_W+:LINE_W] = r.in_data;
      in_beats++;
      if (in_beats == FLIT_BEATS) begin
        offered[wr_seq] = payload_only(in_flit);
        offer_cycle[wr_seq] = r.cycle;
        last_in_cycle[wr_seq] = r.cycle;
        to_peer.offer(offered[wr_seq], wr_seq, r.cycle);
        wr_seq   = seq_add(wr_seq, 1);
        in_beats = 0;
        if (seq_sub(wr_seq, base) > tx_peak) tx_peak = seq_sub(wr_seq, base);
      end
    endfunction

    function void line_in(port_record_t r, port_record_t future[$]);
      int d_late;
      if (!r.rx_valid) return;
      // The block may have moved D over flits whose transfers come later,
      // but only over flits it already holds
      d_late = rx.d;
      repeat (deliveries_after(
          future, DELIVERY_LOOKAHEAD
      )) begin
        if (rx.held(d_late)) d_late = seq_add(d_late, 1);
      end
      rx.beat(r.cycle, r.rx_sof, r.rx_data, r.rx_poison, d_late);
      if (!rx.decided) return;
      if (rx.decided_written && rx.decided_in_order) in_order_last[rx.peer.seq] = r.cycle;
      if ($test$plusargs("LINK_TRACE"))
        $display(
            "%s: %0d got %s %s written %0b (D %0d H %0d front %0d)",
            name,
            r.cycle,
            rx.peer_valid ? header_str(
                rx.peer
            ) : "bad or ignored",
            "",
            rx.decided_written,
            rx.d,
            rx.h,
            rx.front_now
        );
      if (rx.peer_valid) peer_header(r, future);
    endfunction

    // Ack and request from a good peer header, against the sent window.
    // The block applies them a few cycles later, when next may have moved.
    function void peer_header(port_record_t r, port_record_t future[$]);
      link_header_t hdr;
      int next_late;
      bit ok_early, ok_late;
      hdr = rx.peer;
      next_late = next_after(future, NEXT_LOOKAHEAD);

      ok_early = seq_sub(hdr.ack, seq_sub(base, 1)) <= seq_sub(next, base);
      ok_late = seq_sub(hdr.ack, seq_sub(base, 1)) <= seq_sub(next_late, base);
      if (ok_early || ok_late) begin
        if (!ok_early) counters.add(ACK_ERRS, r.cycle, 0);
        if (hdr.ack != seq_sub(base, 1)) begin
          near_expiry(r.cycle);
          for (int x = base; x != seq_add(hdr.ack, 1); x = seq_add(x, 1)) begin
            released_at[x] = r.cycle;
            if (first_sent_at[x] >= 0)
              round_trip.add(int'(r.cycle - (FLIT_BEATS - 1) - first_sent_at[x]));
          end
          base = seq_add(hdr.ack, 1);
          sel_queue.drop_released(base, next_late);
          timer = 0;
          row = 0;
          row_max = 0;
          ack_moves.push_back(r.cycle);
        end
      end else counters.add(ACK_ERRS, r.cycle, 1);

      if (!hdr.req_valid) return;
      ok_early = seq_sub(hdr.req_seq, base) < seq_sub(next, base);
      ok_late  = seq_sub(hdr.req_seq, base) < seq_sub(next_late, base);
      if (!ok_early && !ok_late) begin
        counters.add(REQ_DROPS, r.cycle, 1);
        return;
      end
      if (ok_early != ok_late) counters.add(REQ_DROPS, r.cycle, 0);
      if (hdr.req_kind == REQ_SELECTIVE) begin
        selective_request(hdr.req_seq, r.cycle, ok_early == ok_late);
      end else begin
        // A go-back-N request from the start of a running replay is
        // ignored and leaves the queue as it is, which the checker cannot
        // always tell apart
        sel_queue.all_optional();
        queue_unsure_at = r.cycle;
        start_replay(hdr.req_seq);
      end
    endfunction

    // Selective request into the queue. The block may have picked up to
    // two queued flits whose slots have not reached the port yet, and an
    // expiry close by empties its queue, so near those the outcome is
    // followed both ways: the drop count is unsure and the entry optional.
    function void selective_request(int s, longint cycle, bit held_sure);
      int i, in_flight, room_lo, room_hi;
      bit unsure;
      i = sel_queue.find(s);
      if (i >= 0) begin
        sel_queue.entries[i].merged = cycle;
        if (!sel_queue.entries[i].optional) sel_merges++;
        return;
      end
      in_flight = 0;
      foreach (sel_queue.entries[k])
      if (!sel_queue.entries[k].optional && in_flight < 2 &&
          sel_queue.entries[k].added + 1 <= pick_latest(cycle))
        in_flight++;
      room_lo = REQ_DEPTH - sel_queue.size();
      room_hi = REQ_DEPTH - (sel_queue.sure_size() - in_flight);
      unsure = !held_sure || cycle - queue_unsure_at <= 2 * TIMER_SLACK;
      if (room_hi <= 0) begin
        counters.add(REQ_DROPS, cycle, !unsure);
        return;
      end
      if (room_lo <= 0) begin
        counters.add(REQ_DROPS, cycle, 0);
        unsure = 1;
      end
      sel_queue.insert(s, base, cycle, unsure);
    endfunction

    // Latest cycle at which the block can have picked a slot that has not
    // reached the port: none after a stalled line stops its slots
    function longint pick_latest(longint cycle);
      if (cycle - last_taken > PICK_WINDOW) return last_taken + PICK_WINDOW;
      return cycle + REQ_LAG;
    endfunction

    // A replayed flit that is queued is the queue's pick. Every flit ahead
    // of it in flit order that the block had surely taken before it was
    // picked must have been picked first.
    function bit queue_pick(int s, longint cycle, longint oldest);
      int i;
      longint pick_lo;
      acf_link_sel_queue::entry_t e;
      i = sel_queue.find(s);
      if (i < 0 || sel_queue.entries[i].added >= cycle) return 0;
      e = sel_queue.entries[i];
      pick_lo = (e.added + 1 > oldest) ? e.added + 1 : oldest;
      for (int k = i - 1; k >= 0; k--) begin
        if (sel_queue.entries[k].added + REQ_LAG >= pick_lo) continue;
        if (!sel_queue.entries[k].optional)
          error($sformatf(
                "selective replay of %0d ahead of queued %0d (base %0d)",
                s,
                sel_queue.entries[k].seq,
                base
                ));
        sel_queue.entries.delete(k);
        i--;
      end
      sel_queue.entries.delete(i);
      // A request merged close to the pick may have come after it, and is
      // then queued again
      if (e.merged >= cycle) sel_queue.insert(s, base, e.merged, 0);
      else if (e.merged + REQ_LAG >= pick_lo) sel_queue.insert(s, base, e.merged, 1);
      return 1;
    endfunction

    // A slot that is not a selective replay while a flit is surely queued
    function void queue_idle_check(string what, longint oldest);
      int limit;
      limit = (replay_timeout == 0) ? 1 : replay_timeout;
      if (timer + TIMER_SLACK >= limit || cycle_now - queue_unsure_at <= 2 * TIMER_SLACK) return;
      for (int k = sel_queue.size() - 1; k >= 0; k--) begin
        if (sel_queue.entries[k].added + REQ_LAG >= oldest) continue;
        if (!sel_queue.entries[k].optional)
          error($sformatf("%s sent while %0d was queued for replay", what, sel_queue.entries[k].seq));
        sel_queue.entries.delete(k);
      end
    endfunction

    // Flits on line_tx: header at the first cycle beat 0 is offered, the
    // counters at beat 0 taken, the CRC and payload at the last beat
    function void line_out(port_record_t r);
      if (r.tx_present) header_check(r);
      if (!r.tx_taken) return;
      last_taken = r.cycle;
      if (r.tx_sof) begin
        tx_beats = 0;
        count_sent(r);
        tx_beat0_cycle = r.cycle;
      end
      tx_flit[tx_beats*LINE_W+:LINE_W] = r.tx_data;
      tx_beats++;
      if (tx_beats == FLIT_BEATS) begin
        tx_beats = 0;
        flit_check(r);
      end
    endfunction

    function void header_check(port_record_t r);
      link_header_t hdr;
      longint oldest;
      // The block may build a header up to two slots ahead, so under line
      // stalls it can be older than HEADER_AGE
      hdr = decode_header(r.tx_data[HDR_W-1:0]);
      prev_prev_present = prev_present_cycle;
      prev_present_cycle = tx_present_cycle;
      tx_present_cycle = r.cycle;
      oldest = r.cycle - HEADER_AGE;
      if (prev_prev_present - 8 < oldest) oldest = prev_prev_present - 8;
      if ($test$plusargs("LINK_TRACE"))
        $display(
            "%s: %0d sends %s (model D %0d front %0d, oldest %0d)",
            name,
            r.cycle,
            header_str(
                hdr
            ),
            rx.d,
            rx.front_now,
            oldest
        );
      headers_checked++;
      if (!hdr.spare_zero) error($sformatf("spare header bits set: %s", header_str(hdr)));

      if (hdr.kind == TYPE_INIT) begin
        tx_first_send = 0;
        if (rx.up && rx.up_cycle < oldest) error("INIT sent after the end came up");
        if (hdr.seq != 0 || hdr.ack != SEQ_MASK || hdr.req_valid)
          error($sformatf("INIT with seq %0d ack %0d request %0b", hdr.seq, hdr.ack, hdr.req_valid
                ));
        if (hdr.init_seen && !rx.init_good) error("INIT says seen before a good INIT arrived");
        if (!hdr.init_seen && rx.init_good && rx.init_cycle < oldest)
          error("INIT without init_seen long after a good INIT arrived");
        return;
      end
      if (hdr.kind != TYPE_PAYLOAD && hdr.kind != TYPE_NOP) begin
        error($sformatf("flit of type %0d sent", hdr.kind));
        return;
      end
      if (!rx.up) error($sformatf("%s sent before the end came up", header_str(hdr)));
      if (hdr.init_seen) error("init_seen set outside an INIT");

      if (hdr.kind == TYPE_NOP) begin
        tx_first_send = 0;
        if (hdr.seq != next) error($sformatf("NOP seq %0d, next new flit is %0d", hdr.seq, next));
        if (next != wr_seq && offer_cycle[next] < oldest)
          error($sformatf("NOP sent while flit %0d waited since cycle %0d", next, offer_cycle[next]
                ));
        queue_idle_check("NOP", oldest);
      end else if (hdr.seq == next && next != wr_seq) begin
        tx_first_send = 1;
        next = seq_add(next, 1);
        queue_idle_check($sformatf("new flit %0d", hdr.seq), oldest);
      end else begin
        tx_first_send = 0;
        if (!(seq_sub(hdr.seq, base) < seq_sub(next, base) || released_at[hdr.seq] >= oldest))
          error(
              $sformatf(
              "payload seq %0d is neither new (%0d) nor held [%0d, %0d)", hdr.seq, next, base, next
              ));
        else if (seq_sub(hdr.seq, base) < seq_sub(next, base) &&
                 !queue_pick(hdr.seq, r.cycle, oldest)) begin
          replay_cause(hdr.seq);
          queue_idle_check($sformatf("go-back-N replay of %0d", hdr.seq), oldest);
        end
      end

      ack_check(hdr, r.cycle, oldest, d_at(oldest, r.cycle));
      if (hdr.req_valid) request_check(hdr, r.cycle, oldest, d_at(oldest, r.cycle));
    endfunction

    // Go-back-N from a request or an expiry covers every held flit from
    // its start until nothing is outstanding
    function void start_replay(int from);
      if (!gbn_on || seq_sub(from, base) < seq_sub(gbn_from, base)) gbn_from = from;
      gbn_on = 1;
      gbn_cycle = cycle_now;
    endfunction

    // A replay needs a selective request, a go-back-N request or an
    // expiry. The block may expire up to TIMER_SLACK cycles before the
    // model does.
    function void replay_cause(int s);
      int limit;
      limit = (replay_timeout == 0) ? 1 : replay_timeout;
      if (expiries.size() > 0 || timer + TIMER_SLACK >= limit) start_replay(base);
      if (gbn_on && seq_sub(s, gbn_from) < seq_sub(next, gbn_from)) return;
      error($sformatf(
            "replay of %0d without a request or an expiry (base %0d next %0d)", s, base, next));
    endfunction

    // D as it was at an earlier cycle, for headers built from older state
    function int d_at(longint then, longint now);
      if (now - then >= D_HISTORY) then = now - D_HISTORY + 1;
      if (then < 0) then = 0;
      return d_history[then%D_HISTORY];
    endfunction

    function void ack_check(link_header_t hdr, longint cycle, longint oldest, int d_old);
      int covered;
      covered = seq_add(hdr.ack, 1);
      if (rx.precise) begin
        if (!(covered == rx.front_now || rx.front_end[covered] >= oldest))
          error($sformatf("ack %0d sent, model ack %0d (D %0d H %0d)", hdr.ack, rx.ack(), rx.d, rx.h
                ));
        return;
      end
      // Without an exact window only the safe side is checked
      if (seq_sub(covered, d_old) > RX_FLITS + seq_sub(rx.d, d_old)) begin
        error($sformatf("ack %0d outside the window from D %0d", hdr.ack, d_old));
        return;
      end
      if (seq_sub(covered, d_old) < seq_sub(rx.d, d_old)) return;
      for (int x = rx.d; x != covered; x = seq_add(x, 1))
      if (!rx.received[x]) begin
        error($sformatf("ack %0d covers flit %0d, which was not received good", hdr.ack, x));
        return;
      end

      // Both sides agree again once the window is empty and the ack says so
      if (rx.d == rx.h && covered == rx.h && !rx.any_claim()) rx.precise = 1;
    endfunction

    function void request_check(link_header_t hdr, longint cycle, longint oldest, int d_old);
      int s;
      s = hdr.req_seq;
      if (hdr.req_kind == REQ_SELECTIVE && !sel_en && sel_en_changed < oldest)
        error($sformatf("selective request for %0d with SEL_EN clear", s));
      if (!rx.precise) begin
        if (seq_sub(s, d_old) > RX_FLITS + seq_sub(rx.d, d_old))
          error($sformatf("request for %0d outside the window from D %0d", s, d_old));
        return;
      end
      if (hdr.req_kind == REQ_GO_BACK) begin
        if (!(s == rx.front_now || rx.front_end[s] >= oldest))
          error($sformatf("go-back-N request from %0d, first hole or H is %0d", s, rx.front_now));
      end else begin
        if (!(rx.is_hole(s) || s == rx.h || rx.hole_end[s] >= oldest))
          error($sformatf(
                "selective request for %0d, neither a hole nor H (D %0d H %0d)", s, rx.d, rx.h));
      end
    endfunction

    function void count_sent(port_record_t r);
      link_header_t hdr;
      hdr = decode_header(r.tx_data[HDR_W-1:0]);
      case (hdr.kind)
        TYPE_INIT: begin
          counters.add(TX_NOPS, r.cycle);
          sent_inits++;
        end
        TYPE_NOP: begin
          counters.add(TX_NOPS, r.cycle);
          sent_nops++;
        end
        TYPE_PAYLOAD: begin
          if (tx_first_send) begin
            first_sent_at[hdr.seq] = r.cycle;
            counters.add(TX_PAYLOAD, r.cycle);
            sent_payload++;
            if (measure_latency && last_in_cycle[hdr.seq] >= 0) latency_out(r.cycle, hdr.seq);
          end else begin
            counters.add(TX_REPLAYS, r.cycle);
            sent_replays++;
          end
        end
        default: ;
      endcase
      if (hdr.kind != TYPE_INIT && hdr.req_valid) begin
        counters.add(hdr.req_kind == REQ_GO_BACK ? REQ_GBN : REQ_SEL, r.cycle);
        if (hdr.req_kind == REQ_GO_BACK) gbn_requests++;
        else sel_requests[hdr.req_seq]++;
      end
    endfunction

    // Cycles from the last protocol beat of a new flit to its first line
    // beat, kept by the phase of that last beat within a slot. Only a flit
    // that starts one slot after a NOP counts, because only then was the
    // line idle and ready throughout.
    function void latency_out(longint cycle, int seq);
      longint last;
      int phase, latency;
      last = last_in_cycle[seq];
      latency = int'(cycle - last);
      tx_latency.add(latency);
      if (prev_payload || cycle - prev_beat0 != FLIT_BEATS) return;
      phase = int'(((last - prev_beat0) % FLIT_BEATS + FLIT_BEATS) % FLIT_BEATS);
      if (phase_samples[phase] == 0 || latency > phase_worst[phase]) phase_worst[phase] = latency;
      phase_samples[phase]++;
    endfunction

    function void flit_check(port_record_t r);
      link_header_t hdr;
      hdr = flit_header(tx_flit);
      prev_beat0 = tx_beat0_cycle;
      prev_end = r.cycle;
      prev_payload = (hdr.kind == TYPE_PAYLOAD);
      if (!acf_link_crc::check(tx_flit)) error($sformatf("bad CRC on sent %s", header_str(hdr)));
      if (hdr.kind == TYPE_PAYLOAD && payload_only(tx_flit) != offered[hdr.seq])
        error($sformatf("sent payload seq %0d differs from the flit taken", hdr.seq));
    endfunction

    function void protocol_out(port_record_t r);
      if (!r.out_valid) return;
      out_rows[out_transfers] = r.out_data;
      if (out_transfers == 0) begin
        if (!rx.observe_delivery(r.cycle) && rx.precise)
          error($sformatf("delivered a flit the model does not hold at D %0d", rx.d));
        counters.add(RX_DELIVERED, r.cycle);
        deliver_cycle = r.cycle;
        deliver_seq = seq_sub(rx.d, 1);
        delivered_at[deliver_seq] = r.cycle;
      end
      out_transfers++;
      if (out_transfers == FLIT_BEATS / 2) begin
        flit_t f;
        int seq;
        for (int k = 0; k < FLIT_BEATS / 2; k++) f[k*OUT_W+:OUT_W] = out_rows[k];
        from_peer.take(f, r.cycle, seq);
        if (measure_latency && in_order_last[deliver_seq] >= 0)
          rx_latency.add(int'(deliver_cycle - in_order_last[deliver_seq]));
        in_order_last[deliver_seq] = -1;
        out_transfers = 0;
      end
    endfunction

    // Replay timer as the ports show it. An expiry near an ack move or a
    // first send may or may not happen in the block, so it is unsure.
    function void tick(port_record_t r);
      int limit;
      rx.tick(r.cycle);
      d_history[r.cycle%D_HISTORY] = rx.d;
      while (ack_moves.size() > 0 && ack_moves[0] < r.cycle - 4 * TIMER_SLACK)
      void'(ack_moves.pop_front());
      settle_expiries(r.cycle);
      limit = (replay_timeout == 0) ? 1 : replay_timeout;
      // A request for the next flit may reach the block just after it
      // sends it, so a replay started then outlives an empty window
      if (next == base) begin
        timer = 0;
        if (r.cycle - gbn_cycle > NEXT_LOOKAHEAD) gbn_on = 0;
        return;
      end
      timer++;
      if (timer < limit) return;
      timer = 0;
      row_max++;
      sel_queue.all_optional();
      queue_unsure_at = r.cycle;
      expiries.push_back(r.cycle);
      start_replay(base);
    endfunction

    // The block applies an ack and starts its timer a few cycles apart
    // from the model, so a timer close to its limit when the ack moves may
    // have expired there, more than once for very short timeouts
    function void near_expiry(longint cycle);
      int limit;
      limit = (replay_timeout == 0) ? 1 : replay_timeout;
      if (next == base || timer + 2 * TIMER_SLACK < limit) return;
      for (int i = 0; i <= 2 * TIMER_SLACK / limit && i < 2 * TIMER_SLACK; i++) begin
        counters.add(EXPIRIES, cycle, 0);
        row_max++;
      end
      sel_queue.all_optional();
      queue_unsure_at = cycle;
      start_replay(base);
    endfunction

    // An expiry is sure once no ack moved within TIMER_SLACK either side
    function void settle_expiries(longint now);
      while (expiries.size() > 0 && expiries[0] + TIMER_SLACK < now) begin
        longint cycle;
        bit sure;
        cycle = expiries.pop_front();
        sure  = 1;
        foreach (ack_moves[i])
        if (ack_moves[i] >= cycle - TIMER_SLACK && ack_moves[i] <= cycle + TIMER_SLACK) sure = 0;
        counters.add(EXPIRIES, cycle, sure);
        if ($test$plusargs("LINK_DEBUG"))
          $display("%s: expiry at %0d, sure %0b, base %0d next %0d", name, cycle, sure, base, next);
        if (sure) row++;
        if (sure && row == ((replay_limit == 0) ? 1 : replay_limit) && !retrain_expected) begin
          retrain_expected = 1;
          retrain_due = now + 64;
        end
      end
    endfunction

    //------------------------------------------------------------------
    // Register accesses
    //------------------------------------------------------------------
    function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] v;
      v = old;
      for (int i = 0; i < 4; i++) if (strb[i]) v[8*i+:8] = wdata[8*i+:8];
      return v;
    endfunction

    function void apb(port_record_t r, port_record_t future[$]);
      bit [11:0] a;
      longint first;
      bit mapped;
      bit [31:0] expect_value;
      a = {r.apb_addr[11:2], 2'b00};
      first = r.cycle - 1;
      mapped = (a <= REG_INIT_HOLDOFF) ||
          (a >= REG_COUNTERS && a < REG_COUNTERS + 8 * NUM_COUNTERS);
      if (r.apb_slverr !== !mapped)
        error(
            $sformatf(
            "pslverr %0b on %s of 0x%03h", r.apb_slverr, r.apb_write ? "write" : "read", r.apb_addr
            ));
      if (r.apb_write) begin
        apb_write(a, r.apb_wdata, r.apb_strb, first, r.cycle);
        return;
      end
      reads_checked++;
      if (!mapped) begin
        if (r.apb_rdata != 0) error($sformatf("unmapped read of 0x%03h returned data", a));
        return;
      end
      if (a >= REG_COUNTERS) begin
        int id;
        longint lo, hi;
        id = (a - REG_COUNTERS) / 8;
        if (a[2]) begin
          if (r.apb_rdata != 0)
            error($sformatf("%s high word 0x%08h", COUNTER_NAMES[id], r.apb_rdata));
          return;
        end
        counters.range(id, first, lo, hi);
        // Expiries still waiting to be settled may be in the read too
        if (id == EXPIRIES) foreach (expiries[i]) if (expiries[i] <= first + TIMER_SLACK) hi++;
        if (r.apb_rdata < lo || r.apb_rdata > hi)
          error($sformatf("%s read %0d, model %0d to %0d", COUNTER_NAMES[id], r.apb_rdata, lo, hi));
        return;
      end
      case (a)
        REG_ID: expect_value = ID_VALUE;
        REG_PARAMS:
        expect_value = {8'($clog2(RX_FLITS)), 8'($clog2(TX_FLITS)), 8'(SEQ_W), 8'(FLIT_BEATS)};
        REG_CTRL: expect_value = {31'b0, sel_en};
        REG_STATUS: begin
          // The ports may follow the register a cycle apart. retrain_req
          // is the OR of the three sticky bits.
          bit up_ok, retrain_ok, any;
          int peer_restart, no_init;
          any = r.apb_rdata[0] | r.apb_rdata[2] | r.apb_rdata[3];
          up_ok = 0;
          retrain_ok = 0;
          for (int i = 0; i < 4; i++) begin
            if (r.apb_rdata[1] == link_up_seen[i]) up_ok = 1;
            if (any == retrain_seen[i]) retrain_ok = 1;
          end
          if (future.size() > 0 && r.apb_rdata[1] == future[0].link_up) up_ok = 1;
          if (future.size() > 0 && any == future[0].retrain) retrain_ok = 1;
          peer_restart = rx.peer_restart.state(first);
          no_init = rx.no_init.state(first);
          if (!up_ok || !retrain_ok || r.apb_rdata[31:4] != 0)
            error($sformatf(
                  "STATUS read 0x%08h, link_up and retrain_req were %b %b",
                  r.apb_rdata,
                  link_up_seen[1],
                  retrain_seen[1]
                  ));
          if (peer_restart >= 0 && r.apb_rdata[2] != peer_restart[0])
            error($sformatf("STATUS read 0x%08h, model PEER_RESTART %0d", r.apb_rdata, peer_restart
                  ));
          if (no_init >= 0 && r.apb_rdata[3] != no_init[0])
            error($sformatf("STATUS read 0x%08h, model NO_INIT %0d", r.apb_rdata, no_init));
          if (!r.apb_rdata[0] && retrain_expected && first > retrain_due)
            error($sformatf("STATUS read 0x%08h after REPLAY_LIMIT expiries", r.apb_rdata));
          return;
        end
        REG_REPLAY_TIMEOUT: expect_value = 32'(replay_timeout);
        REG_REPLAY_LIMIT: expect_value = 32'(replay_limit);
        REG_REQ_TIMEOUT: expect_value = 32'(req_timeout);
        REG_INIT_HOLDOFF: expect_value = 32'(init_holdoff);
        default: expect_value = 0;
      endcase
      if (r.apb_rdata != expect_value)
        error($sformatf("read 0x%03h returned 0x%08h, expected 0x%08h", a, r.apb_rdata, expect_value
              ));
    endfunction

    function void apb_write(bit [11:0] a, bit [31:0] wdata, bit [3:0] strb, longint first,
                            longint last);
      case (a)
        REG_CTRL: begin
          if (strb[0]) begin
            if (wdata[0] != sel_en) sel_en_changed = last;
            sel_en = wdata[0];
            rx.sel_en = sel_en;
            if (wdata[1]) counters.clear(first, last);
          end
        end
        REG_STATUS: begin
          if (strb[0] && wdata[0]) retrain_expected = 0;
          if (strb[0] && wdata[2]) rx.peer_restart.clear(first, last);
          if (strb[0] && wdata[3]) rx.no_init.clear(first, last);
        end
        REG_REPLAY_TIMEOUT:
        replay_timeout = int'(merge(32'(replay_timeout), wdata, strb) & 16'hFFFF);
        REG_REPLAY_LIMIT: replay_limit = int'(merge(32'(replay_limit), wdata, strb) & 8'hFF);
        REG_REQ_TIMEOUT: begin
          req_timeout = int'(merge(32'(req_timeout), wdata, strb) & 16'hFFFF);
          rx.req_timeout = req_timeout;
        end
        REG_INIT_HOLDOFF: begin
          init_holdoff = int'(merge(32'(init_holdoff), wdata, strb) & 16'hFFFF);
          rx.init_holdoff = init_holdoff;
        end
        default: ;
      endcase
    endfunction

    function int window_peak();
      return rx.occupancy_peak;
    endfunction
  endclass

  //--------------------------------------------------------------------
  // Environment: two ends, two channels, traffic and APB on each end
  //--------------------------------------------------------------------
  class acf_link_env;
    virtual acf_link_end_if vif[2];
    acf_link_rng rng;
    acf_link_channel channel[2];
    acf_link_traffic traffic[2];
    acf_link_apb apb[2];
    acf_link_end_check check[2];
    acf_link_stream stream[2];
    port_record_t records[2][$];
    bit prev_tx_hold[2];
    longint cycle;
    int unsigned seed;
    bit running;
    bit was_in_reset[2];

    function new(virtual acf_link_end_if vif_a, virtual acf_link_end_if vif_b, int unsigned seed);
      vif[END_A] = vif_a;
      vif[END_B] = vif_b;
      this.seed = seed;
      rng = new(seed);
      channel[END_A] = new("A to B", vif_a, vif_b, rng);
      channel[END_B] = new("B to A", vif_b, vif_a, rng);
      for (int e = 0; e < 2; e++) begin
        traffic[e] = new(vif[e], rng);
        apb[e] = new(vif[e], rng);
        check[e] = new(end_name(e), e);
        stream[e] = new({end_name(e), " to ", end_name(1 - e)});
        prev_tx_hold[e] = 0;
        was_in_reset[e] = 0;
        vif[e].name = (e == END_A) ? "A" : "B";
      end
      check[END_A].to_peer = stream[END_A];
      check[END_A].from_peer = stream[END_B];
      check[END_B].to_peer = stream[END_B];
      check[END_B].from_peer = stream[END_A];
      cycle = 0;
      running = 0;
    endfunction

    // Round trip is both channel delays plus the turnaround of the peer
    function void set_round_trip(int cycles);
      int one_way;
      one_way = (cycles - 2 * FLIT_BEATS - 12) / 2;
      if (one_way < FLIT_BEATS + 2) one_way = FLIT_BEATS + 2;
      channel[END_A].delay = one_way;
      channel[END_B].delay = one_way;
    endfunction

    function void drive();
      for (int e = 0; e < 2; e++) begin
        traffic[e].drive();
        channel[e].drive(cycle);
      end
    endfunction

    function port_record_t record(int e);
      port_record_t r;
      virtual acf_link_end_if v;
      v = vif[e];
      r.cycle = cycle;
      r.in_reset = (v.rst_n !== 1'b1);
      r.in_taken = v.tx_in_valid && v.tx_in_ready === 1'b1;
      r.in_data = v.tx_in_data;
      r.in_ready = v.tx_in_ready;
      r.rx_valid = v.line_rx_valid;
      r.rx_sof = v.line_rx_sof;
      r.rx_poison = v.line_rx_poison;
      r.rx_data = v.line_rx_data;
      r.tx_valid = (v.line_tx_valid === 1'b1);
      r.tx_taken = r.tx_valid && channel[e].ready_now;
      r.tx_sof = (v.line_tx_sof === 1'b1);
      r.tx_present = r.tx_valid && r.tx_sof && !prev_tx_hold[e];
      r.tx_data = v.line_tx_data;
      prev_tx_hold[e] = r.tx_valid && r.tx_sof && !r.tx_taken;
      r.out_valid = (v.rx_out_valid === 1'b1);
      r.out_sof = (v.rx_out_sof === 1'b1);
      r.out_data = v.rx_out_data;
      r.apb_done = v.psel && v.penable && v.pready === 1'b1;
      r.apb_write = v.pwrite;
      r.apb_addr = v.paddr;
      r.apb_wdata = v.pwdata;
      r.apb_strb = v.pstrb;
      r.apb_rdata = v.prdata;
      r.apb_slverr = (v.pslverr === 1'b1);
      r.link_up = (v.link_up === 1'b1);
      r.retrain = (v.retrain_req === 1'b1);
      if (r.in_reset) prev_tx_hold[e] = 0;
      return r;
    endfunction

    function void sample ();
      cycle++;
      acf_link_log::cycle = cycle;
      if (!running) return;
      for (int e = 0; e < 2; e++) begin
        records[e].push_back(record(e));
        traffic[e].sample();
        channel[e].sample(cycle);
      end
      while (records[END_A].size() > PROCESS_LAG) process_one();
    endfunction

    // Resets are applied to the streams before either end's cycle
    function void process_one();
      port_record_t r[2];
      bit reset_now[2];
      for (int e = 0; e < 2; e++) begin
        r[e] = records[e].pop_front();
        reset_now[e] = r[e].in_reset && !was_in_reset[e];
        was_in_reset[e] = r[e].in_reset;
      end
      for (int e = 0; e < 2; e++) begin
        if (reset_now[e]) stream[e].sender_reset();
      end
      for (int e = 0; e < 2; e++) begin
        if (reset_now[e]) begin
          stream[1-e].receiver_reset(check[1-e].rx.up && !reset_now[1-e]);
          check[e].reset();
        end
      end
      for (int e = 0; e < 2; e++) check[e].process(r[e], records[e]);
    endfunction

    function void flush();
      while (records[END_A].size() > 0) process_one();
    endfunction

    task wait_cycles(int n);
      repeat (n) @(negedge vif[END_A].clk);
    endtask

    task reset_ends(bit a, bit b, int cycles = 4);
      @(negedge vif[END_A].clk);
      if (a) begin
        vif[END_A].rst_n = 0;
        apb[END_A].release_bus();
      end
      if (b) begin
        vif[END_B].rst_n = 0;
        apb[END_B].release_bus();
      end
      repeat (cycles) @(negedge vif[END_A].clk);
      vif[END_A].rst_n = 1;
      vif[END_B].rst_n = 1;
    endtask

    task wait_link_up(int budget = 4000);
      while (budget > 0 && !(vif[END_A].link_up === 1'b1 && vif[END_B].link_up === 1'b1)) begin
        @(negedge vif[END_A].clk);
        budget--;
      end
      if (budget == 0) acf_link_log::error("link did not come up");
    endtask

    // Waits until traffic with a flit count has sent it all, stops other
    // traffic, and waits until every flit offered has left
    // The checker runs PROCESS_LAG cycles behind the ports, so the last
    // flits offered reach its queues that much later. Quiet must therefore
    // hold for longer than the lag before nothing can still be due.
    task wait_quiet(int budget = 200000);
      int quiet_cycles;
      quiet_cycles = 0;
      for (int e = 0; e < 2; e++) if (traffic[e].flits_left < 0) traffic[e].stop();
      while (budget > 0) begin
        @(negedge vif[END_A].clk);
        budget--;
        if (traffic[END_A].idle() && traffic[END_B].idle() &&
            check[END_A].to_peer.pending() == 0 && check[END_B].to_peer.pending() == 0 &&
            records[END_A].size() >= PROCESS_LAG)
          quiet_cycles++;
        else quiet_cycles = 0;
        if (quiet_cycles > PROCESS_LAG + 4) break;
      end
      if (budget == 0)
        acf_link_log::error($sformatf(
                            "not quiet: %0d flits A to B and %0d B to A still due",
                            stream[END_A].pending(),
                            stream[END_B].pending()
                            ));
    endtask

    // Counter read, low word then high word; the checker checks both
    task read_counter(int e, int id, output longint value);
      bit [31:0] low, high;
      apb[e].read(REG_COUNTERS + 12'(8 * id), low);
      apb[e].read(REG_COUNTERS + 12'(8 * id + 4), high);
      value = {high[15:0], low};
    endtask

    task read_all_counters(int e);
      longint value;
      for (int id = 0; id < NUM_COUNTERS; id++) read_counter(e, id, value);
    endtask

    task write_reg(int e, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      apb[e].write(addr, data, strb);
    endtask

    task read_reg(int e, bit [11:0] addr, output bit [31:0] data);
      apb[e].read(addr, data);
    endtask

    task set_both(bit [11:0] addr, bit [31:0] data);
      fork
        apb[END_A].write(addr, data);
        apb[END_B].write(addr, data);
      join
    endtask
  endclass

endpackage
