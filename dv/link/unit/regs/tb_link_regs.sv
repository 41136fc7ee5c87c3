// Unit testbench of the link register block against a cycle model
module tb_link_regs;

  localparam integer LINE_W = 320;
  localparam integer FLIT_BEATS = 8;
  localparam integer SEQ_W = 10;
  localparam integer TX_FLITS = 128;
  localparam integer RX_FLITS = 64;
  localparam integer CRC_W = 64;
  localparam [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;

  `include "acf_link_defs.vh"

  // Counters in register order, each as the event bit that feeds it
  localparam int COUNTERS = 16;
  localparam int COUNTER_EVENT[COUNTERS] = '{
      EV_TX_PAYLOAD,
      EV_TX_NOP,
      EV_TX_REPLAY,
      EV_RX_DELIVERED,
      EV_RX_BAD,
      EV_RX_DUP,
      EV_REQ_SEL,
      EV_REQ_GBN,
      EV_REQ_DROP,
      EV_EXPIRY,
      EV_ACK_ERR,
      EV_STRAY,
      EV_IGNORED,
      EV_PAST,
      EV_PEER_RESTART,
      EV_NO_INIT
  };
  localparam logic [31:0] ID_VALUE = 32'hACF1_0100;
  localparam logic [31:0] PARAMS_VALUE = {8'd6, 8'd7, 8'd10, 8'd8};
  localparam int HISTORY = 4;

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
  logic cfg_sel_en;
  logic [TIMER_W-1:0] cfg_replay_timeout;
  logic [LIMIT_W-1:0] cfg_replay_limit;
  logic [TIMER_W-1:0] cfg_req_timeout;
  logic [TIMER_W-1:0] cfg_init_holdoff;
  logic reg_retrain_clear;
  logic reg_retrain_req;
  logic sch_retrain;
  logic rxo_link_up;
  logic [EVENTS-1:0] link_events;

  always #5 clk = ~clk;

  acf_link_regs #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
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
      .cfg_sel_en(cfg_sel_en),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_replay_limit(cfg_replay_limit),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_init_holdoff(cfg_init_holdoff),
      .reg_retrain_clear(reg_retrain_clear),
      .reg_retrain_req(reg_retrain_req),
      .sch_retrain(sch_retrain),
      .rxo_link_up(rxo_link_up),
      .link_events(link_events)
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
  logic m_seen;
  logic m_ready;
  logic m_error;
  logic [31:0] m_rdata;
  logic [15:0] m_capture;
  logic m_sel_en;
  logic [15:0] m_replay_timeout;
  logic [7:0] m_replay_limit;
  logic [15:0] m_req_timeout;
  logic [15:0] m_init_holdoff;
  logic m_retrain_clear;
  logic m_peer_restart;
  logic m_no_init;

  // Counter model from the timing rule: a pulse in cycle e shows in reads
  // whose first access cycle is e + 2 or later, and a CLEAR write whose
  // second access cycle is w removes every pulse up to cycle w, from cycle
  // w + 2 on.
  longint cycle;
  logic [47:0] m_total[COUNTERS];
  logic [47:0] m_total_at[COUNTERS][HISTORY];
  logic [47:0] m_base[COUNTERS];
  logic [47:0] m_offset[COUNTERS];
  longint clear_cycle;

  int errors;
  int checks;
  int cycles_failed;
  int cov_clear;
  int cov_retrain_clear;
  int cov_back_to_back;
  int cov_unmapped;
  int cov_high_reads;
  int cov_capture_other;
  int cov_first_cycle_access;
  int cov_cause_set;
  int cov_cause_cleared;
  int cov_cause_kept;
  int cov_cause_masked;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endtask

  function automatic bit is_mapped(logic [11:0] addr);
    int word;
    word = int'(addr) & ~3;
    return word <= 'h01C || (word >= 'h040 && word < 'h040 + 8 * COUNTERS);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] merged;
    merged = old_value;
    for (int i = 0; i < 4; i++) if (strb[i]) merged[i*8+:8] = data[i*8+:8];
    return merged;
  endfunction

  // Counter value seen by a read whose first access cycle is this one
  function automatic logic [47:0] counter_now(int index);
    if (cycle < 2) return m_offset[index] - m_base[index];
    return m_offset[index] + m_total_at[index][int'((cycle - 2) % HISTORY)] - m_base[index];
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int word;
    int index;
    word = int'(addr) & ~3;
    case (word)
      'h000: return ID_VALUE;
      'h004: return PARAMS_VALUE;
      'h008: return {31'd0, m_sel_en};
      'h00C: return {28'd0, m_no_init, m_peer_restart, rxo_link_up, sch_retrain};
      'h010: return {16'd0, m_replay_timeout};
      'h014: return {24'd0, m_replay_limit};
      'h018: return {16'd0, m_req_timeout};
      'h01C: return {16'd0, m_init_holdoff};
      default: begin
        index = (word - 'h040) / 8;
        if (word % 8 == 4) return {16'd0, m_capture};
        return counter_now(index) [31:0];
      end
    endcase
  endfunction

  task automatic model_reset();
    m_seen = 1'b0;
    m_ready = 1'b0;
    m_error = 1'b0;
    m_rdata = '0;
    m_capture = '0;
    m_sel_en = 1'b1;
    m_replay_timeout = 16'd1024;
    m_replay_limit = 8'd8;
    m_req_timeout = 16'd512;
    m_init_holdoff = 16'd1024;
    m_retrain_clear = 1'b0;
    m_peer_restart = 1'b0;
    m_no_init = 1'b0;
    cycle = 0;
    clear_cycle = -1;
    for (int i = 0; i < COUNTERS; i++) begin
      m_total[i] = '0;
      m_base[i] = '0;
      m_offset[i] = '0;
      for (int h = 0; h < HISTORY; h++) m_total_at[i][h] = '0;
    end
  endtask

  task automatic model_step();
    bit first;
    bit done;
    int word;
    int index;
    bit retrain_clear;
    logic [3:0] status_clear;

    first = psel && penable && m_seen && !m_ready;
    done = psel && penable && m_ready;
    word = int'(paddr) & ~3;
    retrain_clear = 1'b0;
    status_clear = 4'd0;

    // A clear shows from the second cycle after its write
    if (clear_cycle >= 0 && clear_cycle == cycle - 2) begin
      for (int i = 0; i < COUNTERS; i++) begin
        m_base[i] = m_total_at[i][int'(clear_cycle % HISTORY)];
        m_offset[i] = '0;
      end
      clear_cycle = -1;
    end

    // Read data and the error are taken in the first access cycle
    if (first) begin
      m_error = !is_mapped(paddr);
      m_rdata = (pwrite || m_error) ? 32'd0 : model_read(paddr);
      if (!pwrite && !m_error && word >= 'h040 && word % 8 == 0) begin
        index = (word - 'h040) / 8;
        m_capture = counter_now(index) [47:32];
      end
    end

    // Writes apply in the second
    if (done && pwrite && is_mapped(paddr)) begin
      case (word)
        'h008: begin
          if (pstrb[0]) m_sel_en = pwdata[0];
          if (pstrb[0] && pwdata[1]) begin
            clear_cycle = cycle;
            cov_clear++;
          end
        end
        'h00C: begin
          if (pstrb[0]) status_clear = pwdata[3:0];
          retrain_clear = status_clear[0];
          if (retrain_clear) cov_retrain_clear++;
        end
        'h010: m_replay_timeout = merge({16'd0, m_replay_timeout}, pwdata, pstrb) [15:0];
        'h014: m_replay_limit = merge({24'd0, m_replay_limit}, pwdata, pstrb) [7:0];
        'h018: m_req_timeout = merge({16'd0, m_req_timeout}, pwdata, pstrb) [15:0];
        'h01C: m_init_holdoff = merge({16'd0, m_init_holdoff}, pwdata, pstrb) [15:0];
        default: ;
      endcase
    end

    // Retrain causes: a pulse in the cycle of a clearing write wins
    if (link_events[EV_PEER_RESTART]) m_peer_restart = 1'b1;
    else if (status_clear[2]) m_peer_restart = 1'b0;
    if (link_events[EV_NO_INIT]) m_no_init = 1'b1;
    else if (status_clear[3]) m_no_init = 1'b0;

    // Event pulses of this cycle
    for (int i = 0; i < COUNTERS; i++) begin
      if (link_events[COUNTER_EVENT[i]]) m_total[i] += 1;
      m_total_at[i][int'(cycle % HISTORY)] = m_total[i];
    end

    if (psel && !penable) m_seen = 1'b1;
    else if (done) m_seen = 1'b0;
    m_ready = first;
    m_retrain_clear = retrain_clear;
    cycle++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // Outputs against the model after every edge, clear of the stimulus updates
  always @(negedge clk) begin
    int errors_before;
    #1;
    errors_before = errors;
    checks++;
    if (pready !== m_ready) fail($sformatf("pready %b, model %b", pready, m_ready));
    if (pslverr !== (m_ready && m_error))
      fail($sformatf("pslverr %b at 0x%03x, model %b", pslverr, paddr, m_ready && m_error));
    if (prdata !== m_rdata)
      fail($sformatf("prdata 0x%08x at 0x%03x, model 0x%08x", prdata, paddr, m_rdata));
    if (cfg_sel_en !== m_sel_en) fail("cfg_sel_en");
    if (cfg_replay_timeout !== m_replay_timeout) fail("cfg_replay_timeout");
    if (cfg_replay_limit !== m_replay_limit) fail("cfg_replay_limit");
    if (cfg_req_timeout !== m_req_timeout) fail("cfg_req_timeout");
    if (cfg_init_holdoff !== m_init_holdoff) fail("cfg_init_holdoff");
    if (reg_retrain_clear !== m_retrain_clear)
      fail($sformatf("reg_retrain_clear %b, model %b", reg_retrain_clear, m_retrain_clear));
    if (reg_retrain_req !== (sch_retrain || m_peer_restart || m_no_init))
      fail($sformatf("reg_retrain_req %b with sch_retrain %b, PEER_RESTART %b, NO_INIT %b",
                     reg_retrain_req, sch_retrain, m_peer_restart, m_no_init));
    if (errors != errors_before) cycles_failed++;
  end

  // Event pulses and status inputs. Cycle k is the one that ends at clock
  // edge k, so the cycle that starts at a falling edge is edges + 1.
  int event_pct;
  int cause_per_mille;
  bit inputs_held;
  logic [1:0] cause_plan[longint];
  longint edges = 0;

  always @(posedge clk) edges <= edges + 1;

  always @(negedge clk) begin
    if (!rst_n) begin
      link_events <= '0;
    end else begin
      for (int i = 0; i < EVENTS; i++) link_events[i] <= rnd(100) < event_pct;

      // The retrain causes are rare, so their sticky bits are seen clear too
      if (cause_plan.exists(edges + 1)) begin
        link_events[EV_PEER_RESTART] <= cause_plan[edges+1][0];
        link_events[EV_NO_INIT] <= cause_plan[edges+1][1];
        cause_plan.delete(edges + 1);
      end else begin
        link_events[EV_PEER_RESTART] <= rnd(1000) < cause_per_mille;
        link_events[EV_NO_INIT] <= rnd(1000) < cause_per_mille;
      end

      if (!inputs_held) begin
        if (rnd(16) == 0) sch_retrain <= rnd(2);
        if (rnd(16) == 0) rxo_link_up <= rnd(2);
      end
    end
  end

  // APB master, one access per call
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output bit error);
    int waits;
    @(negedge clk);
    if (psel && !penable) fail("setup phase left open");
    if (psel && penable) cov_back_to_back++;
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
    if (error) fail($sformatf("pslverr on a read of 0x%03x", addr));
  endtask

  // Reset values, read straight from the register table
  task automatic check_reset_values();
    logic [31:0] value;
    read_reg(12'h000, value);
    if (value !== 32'hACF1_0100) fail($sformatf("ID 0x%08x", value));
    read_reg(12'h004, value);
    if (value !== {8'd6, 8'd7, 8'd10, 8'd8}) fail($sformatf("PARAMS 0x%08x", value));
    read_reg(12'h008, value);
    if (value !== 32'h0000_0001) fail($sformatf("CTRL 0x%08x after reset", value));
    read_reg(12'h00C, value);
    if (value[31:2] !== 30'd0) fail($sformatf("STATUS 0x%08x after reset", value));
    read_reg(12'h010, value);
    if (value !== 32'd1024) fail($sformatf("REPLAY_TIMEOUT %0d after reset", value));
    read_reg(12'h014, value);
    if (value !== 32'd8) fail($sformatf("REPLAY_LIMIT %0d after reset", value));
    read_reg(12'h018, value);
    if (value !== 32'd512) fail($sformatf("REQ_TIMEOUT %0d after reset", value));
    read_reg(12'h01C, value);
    if (value !== 32'd1024) fail($sformatf("INIT_HOLDOFF %0d after reset", value));
    for (int i = 0; i < COUNTERS; i++) begin
      read_reg(12'(12'h040 + 8 * i), value);
      if (value !== 32'd0) fail($sformatf("counter %0d low word %0d after reset", i, value));
      read_reg(12'(12'h044 + 8 * i), value);
      if (value !== 32'd0) fail($sformatf("counter %0d high word %0d after reset", i, value));
    end
  endtask

  // Unmapped words, reads and writes, with address bits 1:0 set at random
  task automatic check_unmapped();
    logic [31:0] rdata;
    bit error;
    logic [11:0] addr;
    for (int i = 0; i < 200; i++) begin
      case (rnd(3))
        0: addr = 12'(12'h020 + 4 * rnd(8));
        1: addr = 12'(12'h040 + 8 * COUNTERS + 4 * rnd(1024 - 16 - 2 * COUNTERS));
        default: addr = 12'(rnd(4096));
      endcase
      addr[1:0] = 2'(rnd(4));
      apb(rnd(2), addr, rnd32(), 4'(rnd(16)), rdata, error);
      if (!is_mapped(addr)) begin
        cov_unmapped++;
        if (!error) fail($sformatf("no pslverr at unmapped 0x%03x", addr));
        if (!pwrite && rdata !== 0) fail($sformatf("unmapped 0x%03x read 0x%08x", addr, rdata));
      end else if (error) begin
        fail($sformatf("pslverr at mapped 0x%03x", addr));
      end
      if (rnd(3) == 0) idle(1 + rnd(3));
    end
  endtask

  // Random accesses over the whole map, back to back or with gaps
  task automatic random_accesses(int count);
    logic [31:0] rdata;
    bit error;
    logic [11:0] addr;
    logic [31:0] data;
    int index;
    int last_low;
    last_low = -1;
    for (int i = 0; i < count; i++) begin
      data = rnd32();
      case (rnd(10))
        0, 1, 2: begin
          index = rnd(COUNTERS);
          addr = 12'(12'h040 + 8 * index);
          last_low = index;
        end
        3, 4: begin
          index = rnd(COUNTERS);
          addr = 12'(12'h044 + 8 * index);
          cov_high_reads++;
          if (last_low >= 0 && index != last_low) cov_capture_other++;
        end
        5: addr = 12'h008;
        6: addr = 12'h00C;
        7: addr = 12'(12'h010 + 4 * rnd(4));
        8: addr = 12'(4 * rnd(2));
        default: addr = 12'(rnd(4096));
      endcase
      addr[1:0] = 2'(rnd(4));
      // CLEAR only now and then, so the counters grow between clears
      if ((int'(addr) & ~3) == 'h008 && rnd(8) != 0) data[1] = 1'b0;
      apb(rnd(4) == 0, addr, data, 4'(rnd(16)), rdata, error);
      if (rnd(2) == 0) idle(rnd(4));
    end
    idle(1);
  endtask

  // Preload counters near a carry into the high word or near the wrap,
  // with the event traffic stopped so no pulse is in flight
  task automatic preload_counters();
    int saved_pct;
    logic [47:0] value;
    saved_pct = event_pct;
    event_pct = 0;
    idle(4);
    $assertoff(0, dut);
    for (int i = 0; i < COUNTERS; i++) begin
      case (rnd(3))
        0: value = 48'h0000_FFFF_FF00 + 48'(rnd(256));
        1: value = 48'hFFFF_FFFF_FF00 + 48'(rnd(256));
        default: value = {16'(rnd32()), 32'hFFFF_FF00 + 32'(rnd(256))};
      endcase
      case (i)
        0: dut.g_counter[0].count_q = value;
        1: dut.g_counter[1].count_q = value;
        2: dut.g_counter[2].count_q = value;
        3: dut.g_counter[3].count_q = value;
        4: dut.g_counter[4].count_q = value;
        5: dut.g_counter[5].count_q = value;
        6: dut.g_counter[6].count_q = value;
        7: dut.g_counter[7].count_q = value;
        8: dut.g_counter[8].count_q = value;
        9: dut.g_counter[9].count_q = value;
        10: dut.g_counter[10].count_q = value;
        11: dut.g_counter[11].count_q = value;
        12: dut.g_counter[12].count_q = value;
        13: dut.g_counter[13].count_q = value;
        14: dut.g_counter[14].count_q = value;
        default: dut.g_counter[15].count_q = value;
      endcase
      m_offset[i] = value;
      m_base[i] = m_total[i];
    end
    @(negedge clk);
    $asserton(0, dut);
    event_pct = saved_pct;
  endtask

  // Directed CLEAR and RETRAIN writes next to event pulses
  task automatic clear_and_retrain();
    logic [31:0] rdata;
    for (int i = 0; i < 20; i++) begin
      write_reg(12'h008, {30'd0, 1'b1, 1'(rnd(2))}, 4'h1);
      if (rnd(2) == 0) idle(rnd(3));
      read_reg(12'(12'h040 + 8 * rnd(COUNTERS)), rdata);
      write_reg(12'h00C, 32'(rnd(16)), 4'(rnd(16)));
      write_reg(12'h00C, 32'h1, 4'h1);
      read_reg(12'h00C, rdata);
      // A CLEAR without pstrb[0] has no effect
      write_reg(12'h008, 32'h2, 4'hE);
    end
  endtask

  // A STATUS write with a cause pulse planned at an offset from the cycle in
  // which the write applies, its second access cycle
  task automatic status_write_with_pulse(logic [31:0] data, logic [3:0] strb, logic [1:0] causes,
                                         int offset);
    longint apply;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h00C;
    pwdata = data;
    pstrb = strb;
    pprot = 3'(rnd(8));
    apply = edges + 3;
    cause_plan[apply+offset] = causes;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (!pready) fail("STATUS write without pready in its second access cycle");
  endtask

  task automatic expect_status(logic [1:0] causes, string what);
    logic [31:0] value;
    read_reg(12'h00C, value);
    if (value[3:2] !== causes)
      fail($sformatf("%s: STATUS causes %b, expected %b", what, value[3:2], causes));
    if (value[31:4] !== 28'd0) fail($sformatf("%s: STATUS 0x%08x", what, value));
  endtask

  task automatic pulse_causes(logic [1:0] causes);
    cause_plan[edges+2] = causes;
    idle(1);
  endtask

  // Retrain causes with every other input quiet: set, cleared one at a
  // time, a pulse next to the clearing write, the byte strobe, the counters
  // and reg_retrain_req
  task automatic check_retrain_causes();
    int saved_pct;
    int saved_causes;
    int restarts;
    int no_inits;
    logic [31:0] value;
    saved_pct = event_pct;
    saved_causes = cause_per_mille;
    event_pct = 0;
    cause_per_mille = 0;
    inputs_held = 1'b1;
    idle(4);
    sch_retrain = 1'b0;
    rxo_link_up = 1'b0;
    write_reg(12'h00C, 32'hF, 4'h1);
    idle(2);
    expect_status(2'b00, "after clearing");
    if (reg_retrain_req !== 1'b0) fail("reg_retrain_req with no cause");

    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      logic [1:0] cause;
      logic [1:0] other;
      cause = 2'b01 << bit_index;
      other = ~cause;
      pulse_causes(cause);
      idle(1);
      expect_status(cause, "one pulse");
      if (reg_retrain_req !== 1'b1) fail("reg_retrain_req low with a cause set");
      cov_cause_set++;

      // Masked by pstrb, then the other bit's clear, then its own
      write_reg(12'h00C, 32'h0000_000C, 4'hE);
      expect_status(cause, "write without byte 0");
      cov_cause_masked++;
      write_reg(12'h00C, {28'd0, other, 2'b11}, 4'h1);
      expect_status(cause, "write of one to the other cause");
      write_reg(12'h00C, 32'hFFFF_FFF0, 4'hF);
      expect_status(cause, "write of zero");
      write_reg(12'h00C, {28'd0, cause, 2'b00}, 4'h1);
      expect_status(2'b00, "write of one");
      if (reg_retrain_req !== 1'b0) fail("reg_retrain_req after the cause was cleared");
      cov_cause_cleared++;

      // A pulse one cycle before the write is cleared by it, and a pulse in
      // the write's cycle or the one after stays
      for (int offset = -1; offset <= 1; offset++) begin
        pulse_causes(cause);
        idle(1);
        status_write_with_pulse({28'd0, cause, 2'b00}, 4'h1, cause, offset);
        idle(2);
        if (offset < 0) begin
          expect_status(2'b00, "pulse before the clearing write");
        end else begin
          expect_status(cause, $sformatf("pulse %0d cycles after the clearing write", offset));
          if (offset == 0) cov_cause_kept++;
          write_reg(12'h00C, 32'hC, 4'h1);
        end
      end
    end

    // Both at once, one cleared against a pulse of the other
    pulse_causes(2'b11);
    idle(1);
    expect_status(2'b11, "both pulsed");
    status_write_with_pulse(32'hC, 4'h1, 2'b10, 0);
    idle(2);
    expect_status(2'b10, "both cleared against a NO_INIT pulse");
    write_reg(12'h00C, 32'h8, 4'h1);
    expect_status(2'b00, "NO_INIT cleared");

    // The scheduler's request alone
    @(negedge clk);
    sch_retrain = 1'b1;
    #1;
    if (reg_retrain_req !== 1'b1) fail("reg_retrain_req low with sch_retrain");
    @(negedge clk);
    sch_retrain = 1'b0;
    #1;
    if (reg_retrain_req !== 1'b0) fail("reg_retrain_req high after sch_retrain fell");

    // Counters, counted here from the pulses sent
    write_reg(12'h008, 32'h3, 4'h1);
    idle(4);
    restarts = 0;
    no_inits = 0;
    for (int i = 0; i < 40; i++) begin
      logic [1:0] causes;
      causes = 2'(rnd(4));
      restarts += causes[0];
      no_inits += causes[1];
      pulse_causes(causes);
      if (rnd(2) == 0) idle(rnd(3));
    end
    idle(8);
    read_reg(12'h0B0, value);
    if (value !== restarts) fail($sformatf("PEER_RESTARTS %0d, %0d pulses", value, restarts));
    read_reg(12'h0B4, value);
    if (value !== 0) fail($sformatf("PEER_RESTARTS high word %0d", value));
    read_reg(12'h0B8, value);
    if (value !== no_inits) fail($sformatf("NO_INIT %0d, %0d pulses", value, no_inits));
    read_reg(12'h0BC, value);
    if (value !== 0) fail($sformatf("NO_INIT high word %0d", value));
    write_reg(12'h00C, 32'hC, 4'h1);

    inputs_held = 1'b0;
    event_pct = saved_pct;
    cause_per_mille = saved_causes;
  endtask

  // Reset while an access is under way: the access phase held through
  // reset gets no pready, and an access in the first cycle after reset
  // completes normally
  task automatic reset_in_access();
    int saved_pct;
    int saved_causes;
    saved_pct = event_pct;
    saved_causes = cause_per_mille;
    cause_plan[edges+2] = 2'b11;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = rnd(2);
    paddr = 12'(12'h040 + 8 * rnd(COUNTERS));
    pwdata = rnd32();
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    if (rnd(2) == 0) @(negedge clk);
    if (m_peer_restart !== 1'b1 || m_no_init !== 1'b1) fail("retrain causes not set before reset");
    rst_n = 1'b0;
    event_pct = 0;
    cause_per_mille = 0;
    repeat (2 + rnd(3)) @(negedge clk);
    rst_n = 1'b1;
    if (rnd(2) == 0) begin
      repeat (3 + rnd(4)) begin
        @(negedge clk);
        if (pready) fail("pready for an access whose setup phase was in reset");
      end
      idle(1);
      // The setup phase of this access is the first cycle after reset
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h010;
    cov_first_cycle_access++;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (!pready) fail("no pready one cycle into an access set up right after reset");
    @(negedge clk);
    if (pready) fail("pready held");
    psel = 1'b0;
    penable = 1'b0;
    check_reset_values();
    event_pct = saved_pct;
    cause_per_mille = saved_causes;
  endtask

  initial begin
    int seed;
    int accesses;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("accesses=%d", accesses)) accesses = 20000;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101 + 1);
    errors = 0;
    checks = 0;
    cycles_failed = 0;
    cov_clear = 0;
    cov_retrain_clear = 0;
    cov_back_to_back = 0;
    cov_unmapped = 0;
    cov_high_reads = 0;
    cov_capture_other = 0;
    cov_first_cycle_access = 0;
    event_pct = 0;
    cause_per_mille = 0;
    inputs_held = 1'b0;
    cov_cause_set = 0;
    cov_cause_cleared = 0;
    cov_cause_kept = 0;
    cov_cause_masked = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    sch_retrain = 1'b0;
    rxo_link_up = 1'b0;
    link_events = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_reset_values();
    check_unmapped();
    check_retrain_causes();
    event_pct = 30;
    cause_per_mille = 20;
    random_accesses(accesses / 4);
    clear_and_retrain();
    event_pct = 90;
    cause_per_mille = 200;
    random_accesses(accesses / 4);
    preload_counters();
    random_accesses(accesses / 4);
    reset_in_access();
    event_pct = 50;
    cause_per_mille = 5;
    preload_counters();
    clear_and_retrain();
    check_retrain_causes();
    random_accesses(accesses / 4);
    reset_in_access();
    idle(4);

    $display("tb_link_regs: seed %0d, %0d clears, %0d retrain clears, %0d back to back, %0d unmapped",
             seed, cov_clear, cov_retrain_clear, cov_back_to_back, cov_unmapped);
    $display("tb_link_regs: %0d high-word reads, %0d of another counter than the last low word",
             cov_high_reads, cov_capture_other);
    $display("tb_link_regs: retrain causes set %0d, cleared %0d, kept against a clear %0d, masked %0d",
             cov_cause_set, cov_cause_cleared, cov_cause_kept, cov_cause_masked);
    if (cov_clear == 0 || cov_retrain_clear == 0 || cov_back_to_back == 0 || cov_unmapped == 0 ||
        cov_capture_other == 0 || cov_first_cycle_access < 2 || cov_cause_set < 4 ||
        cov_cause_cleared < 4 || cov_cause_kept < 4 || cov_cause_masked < 4)
      fail("a required case was never reached");
    if (errors > cycles_failed) cycles_failed = errors;
    if (checks == 0) cycles_failed = 1;
    $display("tb_link_regs: %0d passed, %0d failed", checks - cycles_failed, cycles_failed);
    $finish;
  end

endmodule
