// Unit testbench of the lane register block with a behavioural receive half
// in a clock of its own
module tb_lane_regs;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
`ifdef TB_FULL_PERIOD
  localparam integer AM_PERIOD = 2048;
`else
  localparam integer AM_PERIOD = 64;
`endif
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  // Record layouts, item codes and widths shared by the two halves
  `include "acf_lane_defs.vh"

  // Register map, as the block's specification gives it
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAMS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_CAUSE = 12'h010;
  localparam logic [11:0] A_IRQ_EN = 12'h014;
  localparam logic [11:0] A_REPAIR = 12'h018;
  localparam logic [11:0] A_THRESH = 12'h01C;
  localparam logic [11:0] A_ERASE = 12'h020;
  localparam logic [11:0] A_LANE_SEL = 12'h024;
  localparam logic [11:0] A_LANE_STATE = 12'h028;
  localparam logic [11:0] A_BEATS = 12'h040;
  localparam int COUNTERS = 5;
  localparam int HALF = 50;
  localparam longint CYCLE = 2 * HALF;
  // Longest time from an event of the receive half to its cause bit, with a
  // toggle still outstanding
  localparam longint CAUSE_LATENCY = 15 * CYCLE;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic phy_clk = 1'b0;
  logic phy_rx_rst_n = 1'b1;
  logic rx_rst_n;
  logic phy_rst_n;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic reg_tx_active;
  logic [REPAIR_W-1:0] reg_repair;
  logic tx_pending = 1'b0;
  logic tx_mode = 1'b0;
  logic reg_cfg_req;
  logic [CFG_W-1:0] reg_cfg_data;
  logic rxs_cfg_ack;
  logic reg_rd_req;
  logic [RD_TAG_W-1:0] reg_rd_tag;
  logic rxs_rd_ack;
  logic [RD_TAG_W-1:0] rxs_rd_tag;
  logic [RD_DATA_W-1:0] rxs_rd_data;
  logic [PHY_CAUSES-1:0] rxs_cause_req;
  logic [PHY_CAUSES-1:0] reg_cause_ack;
  logic rxs_aligned;
  logic rxs_framing_up;
  logic rx_aligned;
  logic irq;

  always #(HALF) clk = ~clk;

  // Receive clock: a period of its own, and it can be stopped
  int phy_half = HALF;
  bit phy_run = 1'b1;

  always begin
    #(phy_half);
    if (phy_run) phy_clk = ~phy_clk;
    else phy_clk = 1'b0;
  end

  // Reset domains from the receive half's reset controller, as in the block.
  // Its flops start unknown, so both outputs are held high until the first
  // reset to give every flop behind them a falling reset edge.
  wire  rx_rst_ctrl;
  wire  phy_rst_ctrl;
  logic reset_start = 1'b1;

  acf_lane_rx_reset u_rx_reset (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_clk(phy_clk),
      .phy_rx_rst_n(phy_rx_rst_n),
      .rx_rst_n(rx_rst_ctrl),
      .phy_rst_n(phy_rst_ctrl)
  );

  assign rx_rst_n  = rx_rst_ctrl | reset_start;
  assign phy_rst_n = phy_rst_ctrl | reset_start;

  acf_lane_regs #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_rst_n(rx_rst_n),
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
      .reg_tx_active(reg_tx_active),
      .reg_repair(reg_repair),
      .tx_pending(tx_pending),
      .tx_mode(tx_mode),
      .reg_cfg_req(reg_cfg_req),
      .reg_cfg_data(reg_cfg_data),
      .rxs_cfg_ack(rxs_cfg_ack),
      .reg_rd_req(reg_rd_req),
      .reg_rd_tag(reg_rd_tag),
      .rxs_rd_ack(rxs_rd_ack),
      .rxs_rd_tag(rxs_rd_tag),
      .rxs_rd_data(rxs_rd_data),
      .rxs_cause_req(rxs_cause_req),
      .reg_cause_ack(reg_cause_ack),
      .rxs_aligned(rxs_aligned),
      .rxs_framing_up(rxs_framing_up),
      .rx_aligned(rx_aligned),
      .irq(irq)
  );

  // Random source
  `include "acf_lane_unit_rng.svh"

  // Checks
  int errors;
  int checks;

  // Statistics of what the test reached
  int repair_taken;
  int repair_rejected;
  int time_outs;
  int blocked_reads;
  int late_answers;
  int reset_reads;
  int reset_cut_reads;
  int reset_answered_reads;
  int release_reads;
  int stale_tags;
  int first_cycle_reads;
  int first_cycle_accesses;
  int phy_reads_done;
  int high_reads;
  int cause_ones;
  int cause_zeros;
  int irq_seen;
  int records_checked;
  int merged_events;
  int access_waits[int];


  task automatic fail(string what);
    errors++;
    checks++;
    if (errors <= 30) $error("%0t: %s", $time, what);
  endtask

  task automatic check(bit ok, string what);
    if (ok) checks++;
    else fail(what);
  endtask

  // Time of the n-th rising edge of clk at or after a time. An edge in the
  // same timestep counts, because a synchronizer may take the change there.
  function automatic longint clk_rise(longint at, int n);
    longint first;
    first = at <= HALF ? 0 : (at - HALF + CYCLE - 1) / CYCLE;
    return HALF + (first + n - 1) * CYCLE;
  endfunction

  // The clk side follows phy_rx_rst_n at its third or fourth rising edge of
  // clk, once the PHY side has followed the move before
  task automatic check_follows(longint moved, longint requested, string what);
    check(moved == clk_rise(requested, 3) || moved == clk_rise(requested, 4), $sformatf(
          "clk side %s at %0t, phy_rx_rst_n changed at %0t", what, moved, requested));
  endtask

  // Waits at most 16 cycles for the clk side to be in or out of reset
  task automatic wait_rx(bit up, string when);
    for (int n = 0; n < 16 && rx_rst_n !== up; n++) @(negedge clk);
    check(rx_rst_n === up, $sformatf("clk side still %s %s", up ? "in reset" : "out of reset", when
          ));
  endtask

  // Transmit status inputs change at random, each value kept by cycle
  logic [1:0] tx_status_at[256];

  function automatic int cycle_slot(longint at);
    return int'((at / CYCLE) % 256);
  endfunction

  always @(negedge clk) begin
    if (rnd(8) == 0) tx_pending = rnd(2);
    if (rnd(8) == 0) tx_mode = rnd(2);
    tx_status_at[cycle_slot($time)] = {tx_mode, tx_pending};
  end

  // Behavioural receive half
  typedef struct {
    longint at;
    logic [CFG_W-1:0] data;
  } record_t;

  typedef struct {
    longint at;
    logic [RD_TAG_W-1:0] tag;
    logic [RD_DATA_W-1:0] data;
    bit stale;
  } answer_t;

  record_t records[$];
  answer_t answers[$];
  longint cause_events[PHY_CAUSES][$];
  longint aligned_changed;
  longint framing_changed;

  // Answer delay in receive clock cycles for the next request; a request
  // taken while hold_answers is set is answered only after it is cleared
  int answer_delay_max = 12;
  bit hold_answers = 1'b0;
  // The next answer carries the sequence bit of the request before it
  bit stale_tag = 1'b0;
  int cfg_delay_max = 0;
  int cause_per_mille = 4;
  int status_per_mille = 3;
  int answers_given = 0;
  bit requests_seen = 0;

  logic [1:0] cfg_req_sync;
  logic [1:0] rd_req_sync;
  logic [PHY_CAUSES-1:0] cause_ack_meta;
  logic [PHY_CAUSES-1:0] cause_ack_sync;
  logic rd_seen;
  logic rd_pending;
  int rd_wait;
  logic [RD_TAG_W-1:0] rd_tag;
  logic cfg_pending;
  int cfg_wait;
  logic [CFG_W-1:0] cfg_taken;
  logic [PHY_CAUSES-1:0] cause_pending;
  logic [15:0] answer_count;

  function automatic logic [RD_DATA_W-1:0] answer_value(logic [RD_TAG_W-1:0] tag,
                                                        logic [15:0] count);
    return {count ^ 16'h5A3C, 4'hA, tag[RD_TAG_W-1:1], 2'b01, count ^ {tag[10:1], 6'h15}};
  endfunction

  always @(posedge phy_clk or negedge phy_rst_n) begin
    if (!phy_rst_n) begin
      cfg_req_sync <= '0;
      rd_req_sync <= '0;
      cause_ack_meta <= '0;
      cause_ack_sync <= '0;
      rxs_cfg_ack <= 1'b0;
      rxs_rd_ack <= 1'b0;
      rxs_rd_tag <= '0;
      rxs_rd_data <= '0;
      rxs_cause_req <= '0;
      rxs_aligned <= 1'b0;
      rxs_framing_up <= 1'b0;
      rd_seen = 1'b0;
      rd_pending = 1'b0;
      cfg_pending = 1'b0;
      cause_pending = '0;
    end else begin
      cfg_req_sync <= {cfg_req_sync[0], reg_cfg_req};
      rd_req_sync <= {rd_req_sync[0], reg_rd_req};
      cause_ack_meta <= reg_cause_ack;
      cause_ack_sync <= cause_ack_meta;

      // Configuration: taken when the toggle arrives, acknowledged later
      if (!cfg_pending && cfg_req_sync[1] != rxs_cfg_ack) begin
        cfg_pending = 1'b1;
        cfg_wait = cfg_delay_max == 0 ? 0 : rnd(cfg_delay_max + 1);
        cfg_taken = reg_cfg_data;
        records.push_back('{$time, reg_cfg_data});
      end
      if (cfg_pending) begin
        if (cfg_wait == 0) begin
          if (reg_cfg_data !== cfg_taken) fail("configuration data changed before its acknowledge");
          rxs_cfg_ack <= cfg_req_sync[1];
          cfg_pending = 1'b0;
        end else begin
          cfg_wait--;
        end
      end

      // Reads: the value captured with the tag and held until the next one
      if (!rd_pending && rd_req_sync[1] != rd_seen) begin
        rd_pending = 1'b1;
        rd_seen = rd_req_sync[1];
        rd_tag = reg_rd_tag;
        rd_wait = rnd(answer_delay_max + 1);
        requests_seen = 1;
      end
      if (rd_pending && !hold_answers) begin
        if (rd_wait == 0) begin
          logic [RD_DATA_W-1:0] value;
          value = answer_value(rd_tag, answer_count);
          answer_count++;
          rxs_rd_tag  <= stale_tag ? rd_tag ^ 1'b1 : rd_tag;
          rxs_rd_data <= value;
          rxs_rd_ack  <= rd_seen;
          answers.push_back('{$time, rd_tag, value, stale_tag});
          stale_tag = 1'b0;
          answers_given++;
          rd_pending = 1'b0;
        end else begin
          rd_wait--;
        end
      end

      // Cause events, sometimes in bursts, merged while a toggle is out
      for (int i = 0; i < PHY_CAUSES; i++) begin
        if (rnd(1000) < cause_per_mille) begin
          int burst;
          burst = rnd(4) == 0 ? 1 + rnd(5) : 1;
          cause_pending[i] = 1'b1;
          for (int b = 0; b < burst; b++) cause_events[i].push_back($time);
        end
        if (cause_pending[i] && cause_ack_sync[i] == rxs_cause_req[i]) begin
          rxs_cause_req[i] <= ~rxs_cause_req[i];
          cause_pending[i] = 1'b0;
        end
      end

      if (rnd(1000) < status_per_mille) begin
        rxs_aligned <= ~rxs_aligned;
        aligned_changed = $time;
      end
      if (rnd(1000) < status_per_mille) begin
        rxs_framing_up <= ~rxs_framing_up;
        framing_changed = $time;
      end
    end
  end

  always @(negedge phy_rst_n) begin
    aligned_changed = $time;
    framing_changed = $time;
  end

  // Blocked state of the register side as the test knows it: set by a time
  // out, cleared for certain a few cycles after the late answer
  bit blocked;
  longint blocked_answer_at;

  // Times of the receive half's reset in clk, and of the last rst_n
  longint rx_fell = 0;
  longint rx_rose = 0;
  longint rst_fell = 0;

  always @(negedge rx_rst_n) begin
    rx_fell = $time;
    blocked = 0;
  end
  always @(posedge rx_rst_n) rx_rose = $time;
  always @(negedge rst_n) rst_fell = $time;

  // Register model, updated at the edge that applies each write
  logic m_tx_active;
  logic [5:0] m_repair_lane[SPARE_LANES];
  logic m_repair_en[SPARE_LANES];
  logic [2:0] m_tol;
  logic [2:0] m_loss;
  logic [31:0] m_erase;
  logic [5:0] m_lane_sel;
  logic [5:0] m_irq_en;
  logic m_config_err;
  logic [15:0] m_capture;
  bit capture_known;
  longint cause_cleared[PHY_CAUSES];

  // Values of the receive configuration over time, newest last
  typedef struct {
    longint at;
    logic [31:0] erase;
    logic [2:0] tol;
    logic [2:0] loss;
  } config_t;
  config_t configs [$];
  longint  restarts[$];
  longint  clears  [$];

  task automatic model_reset();
    m_tx_active = 1'b0;
    for (int j = 0; j < SPARE_LANES; j++) begin
      m_repair_lane[j] = '0;
      m_repair_en[j]   = 1'b0;
    end
    m_tol = 3'd3;
    m_loss = 3'd2;
    m_erase = '0;
    m_lane_sel = '0;
    m_irq_en = '0;
    m_config_err = 1'b0;
    m_capture = '0;
    for (int i = 0; i < PHY_CAUSES; i++) cause_cleared[i] = $time;
    capture_known = 1;
    configs.delete();
    configs.push_back('{$time, m_erase, m_tol, m_loss});
    restarts.delete();
    clears.delete();
  endtask

  function automatic logic [REPAIR_W-1:0] model_repair();
    logic [REPAIR_W-1:0] image;
    for (int j = 0; j < SPARE_LANES; j++)
    image[j*REPAIR_FIELD_W+:REPAIR_FIELD_W] = {m_repair_en[j], m_repair_lane[j]};
    return image;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] merged;
    merged = old_value;
    for (int i = 0; i < 4; i++) if (strb[i]) merged[i*8+:8] = data[i*8+:8];
    return merged;
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    int word;
    word = int'(addr) & ~3;
    return word <= 'h034 || (word >= 'h040 && word <= 'h064);
  endfunction

  function automatic bit is_phy(logic [11:0] addr);
    int word;
    word = int'(addr) & ~3;
    return (word >= 'h028 && word <= 'h034) || (word >= 'h040 && word <= 'h064 && word % 8 == 0);
  endfunction

  // Item and lane of a read of the receive half
  function automatic logic [RD_SEL_W-1:0] phy_select(logic [11:0] addr);
    int word;
    word = int'(addr) & ~3;
    if (word <= 'h034) return {4'((word - 'h028) / 4), m_lane_sel};
    return {4'(4 + (word - 'h040) / 8), 6'd0};
  endfunction

  // A write, applied at the edge that ends its last access cycle
  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int word;
    longint applied;
    word = int'(addr) & ~3;
    applied = $time - 1;
    case (word)
      'h008: begin
        if (strb[0]) begin
          m_tx_active = data[0];
          if (rx_rst_n && data[1]) restarts.push_back(applied);
          if (rx_rst_n && data[2]) clears.push_back(applied);
        end
      end
      'h010: begin
        for (int i = 0; i < PHY_CAUSES; i++) if (strb[0] && data[i]) cause_cleared[i] = applied;
        if (strb[0] && data[CAUSE_CONFIG]) m_config_err = 1'b0;
      end
      'h014:   if (strb[0]) m_irq_en = data[5:0];
      'h018: begin
        logic [5:0] lane[SPARE_LANES];
        logic en[SPARE_LANES];
        bit illegal;
        for (int j = 0; j < SPARE_LANES; j++) begin
          lane[j] = strb[j] ? data[8*j+:6] : m_repair_lane[j];
          en[j]   = strb[j] ? data[8*j+7] : m_repair_en[j];
        end
        illegal = m_tx_active || tx_mode;
        for (int j = 0; j < SPARE_LANES; j++) begin
          if (en[j] && lane[j] >= PHYS_LANES) illegal = 1;
          for (int k = j + 1; k < SPARE_LANES; k++)
          if (en[j] && en[k] && lane[j] == lane[k]) illegal = 1;
        end
        if (illegal) begin
          m_config_err = 1'b1;
          repair_rejected++;
        end else begin
          for (int j = 0; j < SPARE_LANES; j++) begin
            m_repair_lane[j] = lane[j];
            m_repair_en[j]   = en[j];
          end
          repair_taken++;
        end
      end
      'h01C: begin
        if (strb[0]) m_tol = data[2:0];
        if (strb[1]) m_loss = data[10:8];
        configs.push_back('{applied, m_erase, m_tol, m_loss});
      end
      'h020: begin
        m_erase = merge(m_erase, data, strb);
        configs.push_back('{applied, m_erase, m_tol, m_loss});
      end
      'h024:   if (strb[0]) m_lane_sel = data[5:0];
      default: ;
    endcase
  endtask

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int word;
    logic [31:0] value;
    word  = int'(addr) & ~3;
    value = '0;
    case (word)
      'h000: value = 32'hACF2_0001;
      'h004:
      value = {
        3'd0,
        5'(FIFO_DEPTH),
        3'd0,
        5'($clog2(AM_PERIOD)),
        4'(SKEW_WORDS),
        4'(SPARE_LANES),
        8'(DATA_LANES + 1 + SPARE_LANES)
      };
      'h008: value = {31'd0, m_tx_active};
      'h014: value = {26'd0, m_irq_en};
      'h018:
      for (int j = 0; j < SPARE_LANES; j++)
      value[8*j+:8] = {m_repair_en[j], 1'b0, m_repair_lane[j]};
      'h01C: value = {21'd0, m_loss, 5'd0, m_tol};
      'h020: value = m_erase;
      'h024: value = {26'd0, m_lane_sel};
      default: if (word >= 'h044 && word % 8 == 4) value = {16'd0, m_capture};
    endcase
    return value;
  endfunction

  // APB master. The first access cycle's falling edge is first_at, and the
  // register side decides at the next rising edge.
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output bit error, output int waits,
                     output longint first_at, output bit aborted);
    aborted = 0;
    waits = 0;
    rdata = '0;
    error = 0;
    first_at = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : rnd32();
    pstrb = write ? strb : 4'(rnd(16));
    pprot = 3'(rnd(8));
    @(negedge clk);
    if (!rst_n) begin
      aborted = 1;
      psel = 1'b0;
      return;
    end
    penable  = 1'b1;
    first_at = $time;
    do begin
      @(negedge clk);
      waits++;
      if (!rst_n) begin
        aborted = 1;
        psel = 1'b0;
        penable = 1'b0;
        return;
      end
    end while (!pready && waits < 4 * RD_TIMEOUT);
    if (!pready) fail($sformatf("access to 0x%03x never ended", addr));
    rdata = prdata;
    error = pslverr;

    // The transfer ends at the next rising edge, which also applies a write
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (write && !error) model_write(addr, data, strb);
  endtask

  task automatic idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // Outcome of a read of the receive half that was sent: the answer given
  // after its first access cycle with its select, or a time-out. When the
  // clk side enters reset while the read waits, the read ends with pslverr
  // in the next cycle, unless its answer had arrived and it completes at
  // that edge.
  task automatic check_phy_answer(logic [11:0] addr, logic [31:0] rdata, bit error, int waits,
                                  longint first_at);
    logic [RD_SEL_W-1:0] select;
    int found;
    int early;
    answer_t answer;
    longint ready_at;
    select = phy_select(addr);
    found = 0;
    early = 0;
    ready_at = first_at + longint'(waits) * CYCLE - HALF;
    foreach (answers[i]) begin
      if (answers[i].at > first_at && !answers[i].stale) begin
        found++;
        answer = answers[i];
        if (answers[i].at + 4 * CYCLE <= rx_fell) early++;
      end
    end
    if (rx_fell > first_at && rx_fell <= ready_at && error) begin
      check(rdata == 0 && ready_at == rx_fell + CYCLE, $sformatf(
            "read of 0x%03x cut by a reset at %0t: pready at %0t, data 0x%08x",
            addr,
            rx_fell,
            ready_at,
            rdata
            ));
      check(early == 0, $sformatf("read of 0x%03x answered before a reset ended with pslverr", addr
            ));
      reset_cut_reads++;
      return;
    end
    if (rx_fell > first_at && rx_fell <= ready_at) begin
      check(ready_at == rx_fell && found == 1 && answer.at < rx_fell, $sformatf(
            "read of 0x%03x completed at %0t across a reset at %0t", addr, ready_at, rx_fell));
      reset_answered_reads++;
    end
    if (found == 0) begin
      check(error && waits == RD_TIMEOUT, $sformatf(
            "read of 0x%03x without answer: pslverr %b after %0d wait states", addr, error, waits));
      if (error) begin
        time_outs++;
        blocked = 1;
        blocked_answer_at = 0;
      end
      return;
    end
    check(found == 1, $sformatf("%0d answers to one read", found));
    check(!error, $sformatf("pslverr on answered read of 0x%03x", addr));
    check(answer.tag[RD_TAG_W-1:1] == select, $sformatf(
          "read of 0x%03x completed by the answer for select 0x%03x, expected 0x%03x",
          addr,
          answer.tag[RD_TAG_W-1:1],
          select
          ));
    check(answer.at < first_at + longint'(waits) * CYCLE, "read ended before its answer");
    check(first_at + longint'(waits) * CYCLE - answer.at <= 4 * CYCLE, $sformatf(
          "read ended %0d after its answer", first_at + longint'(waits) * CYCLE - answer.at));
    if (select[LANE_IDX_W+:RD_ITEM_W] < RD_BEATS && select[LANE_IDX_W-1:0] >= PHYS_LANES)
      check(rdata == 0, $sformatf("LANE_SEL %0d read 0x%08x", select[LANE_IDX_W-1:0], rdata));
    else
      check(rdata == answer.data[31:0], $sformatf(
            "read of 0x%03x gave 0x%08x, answer 0x%08x", addr, rdata, answer.data[31:0]));
    if (select[LANE_IDX_W+:RD_ITEM_W] >= RD_BEATS) begin
      m_capture = answer.data[47:32];
      capture_known = 1;
    end
    phy_reads_done++;
    answers.delete();
  endtask

  // One access of any kind with its checks. A read of the receive half is
  // checked against the state the test knows: in reset, blocked, or sent.
  task automatic access (bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] rdata;
    logic [31:0] expected;
    bit error;
    int waits;
    longint first_at;
    bit aborted;
    logic rx_up;
    bit rx_down;
    bit sure_blocked;
    bit sure_free;
    logic irq_first;
    logic [5:0] irq_en_first;

    irq_en_first = m_irq_en;
    answers.delete();
    fork
      apb(write, addr, data, strb, rdata, error, waits, first_at, aborted);
      begin
        // irq and the receive half's clk-side reset in the first access cycle
        @(negedge clk);
        @(negedge clk);
        irq_first = irq;
        rx_up = rx_rst_n;
      end
    join
    if (aborted) return;

    // The clk side enters and leaves reset at rising edges of clk, so its
    // state in the first access cycle is what the register side decides on
    rx_down = !rx_up;
    sure_blocked = blocked && (blocked_answer_at == 0 || first_at + HALF < blocked_answer_at);
    sure_free = !blocked || (blocked_answer_at != 0 && first_at > blocked_answer_at + 4 * CYCLE);
    access_waits[waits]++;

    if (!is_mapped(addr)) begin
      check(error && waits == 1 && (write || rdata == 0), $sformatf(
            "unmapped 0x%03x: pslverr %b, data 0x%08x, %0d wait states", addr, error, rdata, waits
            ));
      return;
    end

    if (write || !is_phy(addr)) begin
      check(!error && waits == 1, $sformatf(
            "0x%03x: pslverr %b after %0d wait states", addr, error, waits));
      if (write) return;
      expected = model_read(addr);
      case (int'(addr) & ~3)
        'h00C: begin
          logic [31:0] mask;
          mask = 32'h0000_0018;
          expected[4:3] = tx_status_at[cycle_slot(first_at)];
          mask[0] = 1;
          expected[0] = rx_down;
          if (rx_down) begin
            mask[2:1] = 2'b11;
            expected[2:1] = 2'b00;
          end
          if (rx_up && aligned_changed + 4 * CYCLE <= first_at) begin
            mask[1] = 1;
            expected[1] = rxs_aligned;
          end
          if (rx_up && framing_changed + 4 * CYCLE <= first_at) begin
            mask[2] = 1;
            expected[2] = rxs_framing_up;
          end
          if (sure_blocked || sure_free) begin
            mask[5] = 1;
            expected[5] = sure_blocked;
          end
          mask[31:6] = '1;
          expected[31:6] = '0;
          check((rdata & mask) == (expected & mask), $sformatf(
                "STATUS 0x%08x, expected 0x%08x under mask 0x%08x", rdata, expected, mask));
        end
        'h010: begin
          logic [31:0] must_one;
          logic [31:0] must_zero;
          must_one = '0;
          must_zero = 32'hFFFF_FFC0;
          must_one[CAUSE_CONFIG] = m_config_err;
          must_zero[CAUSE_CONFIG] = !m_config_err;
          for (int i = 0; i < PHY_CAUSES; i++) begin
            bit late;
            bit recent;
            late   = 0;
            recent = 0;
            while (cause_events[i].size() > 0 &&
                   cause_events[i][0] + 2 * CAUSE_LATENCY < cause_cleared[i])
            void'(cause_events[i].pop_front());
            // An event between the clk side's entry into reset and the PHY
            // side's is lost with the request that carried it
            for (int k = 0; k < cause_events[i].size(); k++) begin
              longint at;
              at = cause_events[i][k];
              if (at > cause_cleared[i] && at + CAUSE_LATENCY <= first_at && rx_up &&
                  at > rx_rose && (rx_fell < rx_rose || rx_fell > first_at))
                late = 1;
              if (at + CAUSE_LATENCY > cause_cleared[i]) recent = 1;
            end
            must_one[i]  = late;
            must_zero[i] = !recent;
          end
          check((rdata & must_one) == must_one && (rdata & must_zero) == 0, $sformatf(
                "CAUSE 0x%08x, must be set 0x%08x, must be clear 0x%08x", rdata, must_one, must_zero
                ));
          cause_ones += $countones(must_one);
          cause_zeros += $countones(must_zero[PHY_CAUSES-1:0]);
          check(irq_first === |(rdata[5:0] & irq_en_first), $sformatf(
                "irq %b with CAUSE 0x%02x and IRQ_EN 0x%02x", irq_first, rdata[5:0], irq_en_first));
          if (irq_first) irq_seen++;
        end
        default: begin
          if ((int'(addr) & ~3) < 'h044 || capture_known)
            check(rdata === expected, $sformatf(
                  "0x%03x read 0x%08x, expected 0x%08x", addr, rdata, expected));
          if ((int'(addr) & ~3) >= 'h044 && capture_known) high_reads++;
        end
      endcase
      return;
    end

    // Reads of the receive half
    if (rx_down || sure_blocked) begin
      check(error && waits == 1 && rdata == 0, $sformatf(
            "read of 0x%03x with the receive half %s: pslverr %b after %0d wait states",
            addr,
            rx_down ? "in reset" : "blocked",
            error,
            waits
            ));
      if (rx_down) reset_reads++;
      else blocked_reads++;
      return;
    end
    if (!rx_up || !sure_free) begin
      // Near a change of either state: any orderly outcome
      check(error ? rdata == 0 : 1, "pslverr with data");
      if (!error) capture_known = 0;
      return;
    end
    if (blocked) blocked = 0;
    check_phy_answer(addr, rdata, error, waits, first_at);
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    access (1'b1, addr, data, strb);
  endtask

  task automatic read_reg(logic [11:0] addr);
    access (1'b0, addr, 32'd0, 4'd0);
  endtask

  // A read of the receive half that waits for its answer or times out,
  // started in a thread of its own so that the test can act meanwhile
  bit read_running;

  task automatic read_background(logic [11:0] addr);
    read_running = 1;
    fork
      begin
        read_reg(addr);
        read_running = 0;
      end
    join_none
  endtask

  task automatic wait_read();
    while (read_running) @(negedge clk);
  endtask

  // Outputs to the transmitter follow the model
  always @(negedge clk) begin
    if (rst_n) begin
      if (reg_tx_active !== m_tx_active) fail("reg_tx_active differs from CTRL.TX_ACTIVE");
      if (reg_repair !== model_repair()) fail("reg_repair differs from REPAIR");
    end
    if (!rst_n && pready) fail("pready while rst_n is low");
    if (rx_rst_n && aligned_changed + 4 * CYCLE <= $time && rx_aligned !== rxs_aligned)
      fail("rx_aligned does not follow the receive half");
    if (!rx_rst_n && rx_aligned) fail("rx_aligned while the receive half is in reset");
  end

  // Configuration records. A record goes out at the rising edge where the
  // request toggles, with the values in force before that edge and the
  // commands written since the previous record, and the receive half takes
  // the records in that order.
  longint sends[$];
  logic cfg_req_last = 1'b0;
  int records_seen;

  always @(negedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      check_records();
      sends.delete();
      records.delete();
      records_seen = 0;
      cfg_req_last = 1'b0;
    end else if (reg_cfg_req !== cfg_req_last) begin
      sends.push_back($time - HALF);
      cfg_req_last = reg_cfg_req;
    end
  end

  function automatic bit commands_between(ref longint commands[$], input longint from,
                                          input longint upto);
    foreach (commands[i]) if (commands[i] >= from && commands[i] < upto) return 1;
    return 0;
  endfunction

  task automatic check_records();
    while (records_seen < records.size()) begin
      record_t record;
      longint  sent;
      longint  previous;
      config_t expected;
      record = records[records_seen];
      if (records_seen >= sends.size()) begin
        fail("configuration record taken without a request");
        records_seen++;
        continue;
      end
      sent = sends[records_seen];
      previous = records_seen == 0 ? rx_rose : sends[records_seen-1];
      records_seen++;
      foreach (configs[i]) if (configs[i].at < sent) expected = configs[i];
      check(
          record.data[CFG_ERASE_LO+:DATA_LANES] == expected.erase &&
              record.data[CFG_TOL_LO+:TOL_W] == expected.tol &&
              record.data[CFG_LOSS_LO+:LOSS_W] == expected.loss,
          $sformatf(
          "record 0x%010x sent at %0t, expected ERASE 0x%08x, tolerance %0d, loss %0d",
          record.data,
          sent,
          expected.erase,
          expected.tol,
          expected.loss
          ));
      check(record.data[CFG_RESTART] == commands_between(restarts, previous, sent), $sformatf(
            "record sent at %0t has restart %b", sent, record.data[CFG_RESTART]));
      check(record.data[CFG_CLEAR] == commands_between(clears, previous, sent), $sformatf(
            "record sent at %0t has clear %b", sent, record.data[CFG_CLEAR]));
      records_checked++;
    end
  endtask

  // After a quiet spell the newest record has the values in force, and every
  // command has gone across
  task automatic check_settled(string when);
    idle(40 + cfg_delay_max * 2);
    check_records();
    if (!rx_rst_n || !phy_rst_n) return;
    check(records.size() > 0, {"no configuration record ", when});
    check(sends.size() == records.size(), {"a configuration record was not taken ", when});
    if (records.size() > 0) begin
      record_t record;
      record = records[$];
      check(
          record.data[CFG_ERASE_LO+:DATA_LANES] == m_erase &&
              record.data[CFG_TOL_LO+:TOL_W] == m_tol && record.data[CFG_LOSS_LO+:LOSS_W] == m_loss,
          $sformatf("last record 0x%010x %s is not the configuration in force", record.data, when));
      check(!commands_between(restarts, sends[$], $time) && !commands_between(
            clears, sends[$], $time), {"a command was not sent ", when});
    end
  endtask

  // Scenarios
  task automatic check_reset_values();
    for (int word = 0; word <= 'h064; word += 4) if (!is_phy(12'(word))) read_reg(12'(word));
  endtask

  function automatic logic [11:0] random_address();
    logic [11:0] addr;
    case (rnd(
        12
    ))
      0, 1: addr = 12'(4 * rnd(10));
      2, 3: addr = 12'(A_LANE_STATE + 4 * rnd(4));
      4, 5: addr = 12'(A_BEATS + 8 * rnd(COUNTERS));
      6: addr = 12'(A_BEATS + 4 + 8 * rnd(COUNTERS));
      7: addr = A_STATUS;
      8: addr = A_CAUSE;
      9: addr = 12'(12'h038 + 4 * rnd(2));
      10: addr = 12'(12'h068 + 4 * rnd(64));
      default: addr = 12'(rnd(4096));
    endcase
    addr[1:0] = 2'(rnd(4));
    return addr;
  endfunction

  task automatic random_accesses(int count);
    for (int n = 0; n < count; n++) begin
      logic [11:0] addr;
      logic [31:0] data;
      bit write;
      addr  = random_address();
      data  = rnd32();
      write = rnd(3) == 0;
      case (int'(addr) & ~3)
        'h008: data[2:1] = rnd(8) == 0 ? data[2:1] : 2'b00;
        'h010: data = rnd(2) ? data : 32'h0;
        'h018: if (rnd(2)) data = legal_repair();
        'h024:
        data[5:0] = rnd(6) == 0 ? 6'(PHYS_LANES + rnd(64 - PHYS_LANES)) : 6'(rnd(PHYS_LANES));
        default: ;
      endcase
      access (write, addr, data, 4'(rnd(16)));
      if (rnd(3) == 0) idle(1 + rnd(4));
    end
    idle(1);
  endtask

  function automatic logic [31:0] legal_repair();
    logic [31:0] data;
    int first;
    data = rnd32();
    first = rnd(PHYS_LANES);
    data[5:0] = 6'(first);
    data[13:8] = 6'((first + 1 + rnd(PHYS_LANES - 1)) % PHYS_LANES);
    return data;
  endfunction

  // REPAIR: legal sets in TRAIN are taken; in ACTIVE, with a lane named
  // twice or out of range, the write is ignored and CONFIG_ERR is set
  task automatic repair_cases();
    logic [31:0] data;
    write_reg(A_CTRL, 32'h0, 4'h1);
    write_reg(A_CAUSE, 32'h3F, 4'h1);
    for (int n = 0; n < 12; n++) begin
      data = legal_repair();
      case (n % 4)
        1: data[13:8] = data[5:0];
        2: data[8*rnd(2)+:6] = 6'(PHYS_LANES + rnd(64 - PHYS_LANES));
        3: begin
          write_reg(A_CTRL, 32'h1, 4'h1);
          data = legal_repair();
        end
        default: ;
      endcase
      data[7]  = n % 4 == 1 ? 1'b1 : 1'(rnd(2));
      data[15] = n % 4 == 1 ? 1'b1 : 1'(rnd(2));
      if (n % 4 == 2) begin
        data[7]  = 1'b1;
        data[15] = 1'b1;
      end
      write_reg(A_REPAIR, data, 4'(rnd(2) ? 4'hF : 4'(rnd(16))));
      read_reg(A_REPAIR);
      read_reg(A_CAUSE);
      if (n % 4 == 3) write_reg(A_CTRL, 32'h0, 4'h1);
      if (rnd(2)) write_reg(A_CAUSE, 32'h20, 4'h1);
    end
  endtask

  // Configuration writes: one alone reaches the receive half within 16
  // cycles; several back to back are all sent, the last values last
  task automatic config_cases();
    int records_before;
    longint written;
    cfg_delay_max = 0;
    idle(30);
    check_records();
    records_before = records.size();
    write_reg(A_ERASE, rnd32(), 4'(rnd(16)));
    written = $time;
    idle(20);
    check(records.size() > records_before, "no record after an ERASE write");
    if (records.size() > records_before)
      check(records[records_before].at - written <= 16 * CYCLE, $sformatf(
            "record %0t after the write", records[records_before].at - written));
    check_settled("after one write");

    cfg_delay_max = rnd(2) ? 0 : 1 + rnd(20);
    for (int n = 0; n < 3 + rnd(6); n++) begin
      case (rnd(
          4
      ))
        0: write_reg(A_THRESH, rnd32(), 4'(rnd(16)));
        1: write_reg(A_ERASE, rnd32(), 4'(rnd(16)));
        2: write_reg(A_CTRL, {29'd0, 2'(rnd(4)), 1'(m_tx_active)}, 4'h1);
        default: read_reg(A_STATUS);
      endcase
      if (rnd(2)) idle(rnd(6));
    end
    check_settled("after a burst of writes");
    cfg_delay_max = 0;
  endtask

  // A read whose answer stops, by a stopped receive clock or an answer held
  // back: it times out, reads of the receive half then fail at once until
  // the late answer arrives, and reads after it, of other lanes too, get
  // their own answers
  task automatic late_answer_case(bit stop_clock);
    logic [5:0] lane;
    lane = 6'(rnd(PHYS_LANES));
    write_reg(A_LANE_SEL, {26'd0, lane}, 4'h1);
    idle(rnd(3));
    answer_delay_max = 4;
    if (stop_clock) begin
      read_background(12'(A_LANE_STATE + 4 * rnd(4)));
      // Stop just after the request has left the register side
      @(reg_rd_req);
      repeat (rnd(2)) @(posedge phy_clk);
      phy_run = 0;
    end else begin
      hold_answers = 1;
      read_background(rnd(2) ? 12'(A_LANE_STATE + 4 * rnd(4)) : 12'(A_BEATS + 8 * rnd(COUNTERS)));
    end
    wait_read();
    check(blocked, "a read without answer did not time out");
    read_reg(A_STATUS);
    for (int n = 0; n < 1 + rnd(3); n++) begin
      write_reg(A_LANE_SEL, {26'd0, 6'(rnd(PHYS_LANES))}, 4'h1);
      read_reg(rnd(2) ? 12'(A_LANE_STATE + 4 * rnd(4)) : 12'(A_BEATS + 8 * rnd(COUNTERS)));
      read_reg(A_BEATS + 4);
    end

    // The late answer, then reads of other lanes
    idle(rnd(20));
    answers_given = 0;
    phy_run = 1;
    hold_answers = 0;
    while (answers_given == 0) @(negedge clk);
    blocked_answer_at = $time;
    late_answers++;
    idle(6);
    read_reg(A_STATUS);
    for (int n = 0; n < 3; n++) begin
      logic [5:0] other;
      other = 6'((lane + 1 + rnd(PHYS_LANES - 1)) % PHYS_LANES);
      write_reg(A_LANE_SEL, {26'd0, other}, 4'h1);
      read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
    end
    read_reg(12'(A_BEATS + 8 * rnd(COUNTERS)));
    answer_delay_max = 12;
  endtask

  // An answer whose tag is not the outstanding one completes nothing: the
  // read times out and reads stay blocked until the receive half is reset
  task automatic stale_tag_case();
    stale_tag = 1;
    read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
    check(blocked, "a read took an answer with another tag");
    idle(10);
    read_reg(A_STATUS);
    read_reg(12'(A_BEATS + 8 * rnd(COUNTERS)));
    stale_tags++;
    // Only a reset of the receive half ends this
    phy_rx_rst_n = 1'b0;
    idle(4 + rnd(4));
    read_reg(A_STATUS);
    blocked = 0;
    @(negedge clk);
    phy_rx_rst_n = 1'b1;
    wait_rx(1'b1, "after a stale answer");
    read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
    check_settled("after a stale answer");
  endtask

  // Causes arriving while they are being cleared: an event wins
  task automatic cause_storm();
    cause_per_mille = 300;
    write_reg(A_IRQ_EN, rnd32(), 4'h1);
    for (int n = 0; n < 40; n++) write_reg(A_CAUSE, 32'h1F, 4'h1);
    cause_per_mille = 0;
    idle(30);
    read_reg(A_CAUSE);
    write_reg(A_CAUSE, 32'h3F, 4'h1);
    read_reg(A_CAUSE);
  endtask

  // The receive half reset in the middle of a read. Held back, or given a
  // cycle after phy_rx_rst_n falls, the answer comes too late and the read
  // fails; given in the same cycle, it reaches the register side before the
  // clk side enters reset and completes the read. A read in the first cycle
  // after the release still fails, and the next one, in the first cycle
  // after the clk side leaves reset, is answered as usual.
  int rx_reset_rounds = 0;

  task automatic rx_reset_case();
    int answer_timing;
    longint requested;
    longint released;
    int answers_before;
    int cut_before;
    int answered_before;

    answer_timing = rx_reset_rounds % 3;
    rx_reset_rounds++;
    hold_answers = 1;
    answer_delay_max = 0;
    read_background(rnd(2) ? 12'(A_LANE_STATE + 4 * rnd(4)) : 12'(A_BEATS + 8 * rnd(COUNTERS)));
    for (int n = 0; n < 16 && !rd_pending; n++) @(negedge clk);
    check(rd_pending, "read request did not reach the receive half");
    repeat (rnd(8)) @(negedge clk);
    answers_before = answers_given;
    cut_before = reset_cut_reads;
    answered_before = reset_answered_reads;
    case (answer_timing)
      0: begin
        #(1 + rnd(2 * HALF - 2)) phy_rx_rst_n = 1'b0;
        requested = $time;
      end
      1: begin
        // An answer given at a rising edge of clk is sampled at the next
        // one, so the reset then falls just after that edge to stay in the
        // answer's cycle
        hold_answers = 0;
        for (int n = 0; n < 40 && answers_given == answers_before; n++) @(answers_given or clk);
        if (($time - HALF) % CYCLE == 0) #1;
        phy_rx_rst_n = 1'b0;
        requested = $time;
      end
      default: begin
        #(1 + rnd(2 * HALF - 2)) phy_rx_rst_n = 1'b0;
        requested = $time;
        #(CYCLE) hold_answers = 0;
      end
    endcase
    wait_read();
    if (answer_timing == 1)
      check(reset_cut_reads > cut_before || reset_answered_reads > answered_before,
            "read answered as the receive half entered reset not ended by either");
    else check(reset_cut_reads > cut_before, "read under a receive reset not cut by it");
    wait_rx(1'b0, "after a reset during a read");
    check_follows(rx_fell, requested, "entered reset");
    blocked = 0;
    hold_answers = 0;
    answer_delay_max = 12;

    // In reset: STATUS, reads of the receive half, and a configuration
    // write that must go across once the reset ends
    idle(3);
    read_reg(A_STATUS);
    read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
    write_reg(A_THRESH, rnd32(), 4'h3);
    if (rnd(2)) write_reg(A_CTRL, {29'd0, 2'b11, 1'(m_tx_active)}, 4'h1);
    idle(rnd(10));

    // Release inside the first access cycle of a read
    check_records();
    fork
      read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
      begin
        longint setup_at;
        @(negedge clk);
        setup_at = $time;
        #(HALF + 1 + rnd(CYCLE - 2)) phy_rx_rst_n = 1'b1;
        released = $time;
        #(setup_at + 2 * CYCLE - $time);
        check(pready && pslverr && prdata == 0,
              "read in the first cycle after the release did not end with pslverr");
        release_reads++;
      end
    join

    // The next read's first access cycle follows the third edge
    fork
      read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
      begin
        @(negedge clk);
        @(negedge clk);
        if (rx_rst_n && $time - rx_rose == HALF) first_cycle_reads++;
      end
    join
    wait_rx(1'b1, "after the release");
    check_follows(rx_rose, released, "left reset");
    check_settled("after a receive reset");
    check(records.size() > 0, "configuration not sent again after the receive reset");
  endtask

  // rst_n in the middle of traffic: pready stays low, every register is back
  // to its reset value, and an access in the first cycle after it is taken
  task automatic full_reset_case();
    longint released;
    fork
      begin
        if (rnd(2)) begin
          answer_delay_max = 40;
          read_reg(12'(A_LANE_STATE + 4 * rnd(4)));
        end else begin
          random_accesses(3);
        end
      end
      begin
        repeat (2 + rnd(8)) @(negedge clk);
        #(1 + rnd(2 * HALF - 2)) rst_n = 1'b0;
      end
    join
    answer_delay_max = 12;
    idle(2 + rnd(5));
    model_reset();
    blocked = 0;
    records.delete();
    records_seen = 0;

    // Released at a falling edge with the setup phase in the same half
    // cycle, so the access phase is the first cycle out of reset
    @(negedge clk);
    rst_n = 1'b1;
    released = $time;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_ID;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == 32'hACF2_0001, "access in the first cycle after reset");
    first_cycle_accesses++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(rx_rst_n && rx_rose == clk_rise(released, 3), $sformatf(
          "clk side left reset at %0t, rst_n rose at %0t", rx_rose, released));
    check_reset_values();
    check_settled("after reset");
  endtask

  initial begin
    int seed;
    int rounds;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 120;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101 + 1);
    void'(rnd32());
    phy_half = HALF - 4 + rnd(9);

    errors = 0;
    checks = 0;
    repair_taken = 0;
    repair_rejected = 0;
    time_outs = 0;
    blocked_reads = 0;
    late_answers = 0;
    reset_reads = 0;
    reset_cut_reads = 0;
    reset_answered_reads = 0;
    release_reads = 0;
    stale_tags = 0;
    first_cycle_reads = 0;
    first_cycle_accesses = 0;
    phy_reads_done = 0;
    high_reads = 0;
    cause_ones = 0;
    cause_zeros = 0;
    irq_seen = 0;
    records_checked = 0;
    records_seen = 0;
    blocked = 0;
    blocked_answer_at = 0;
    read_running = 0;
    answer_count = 0;
    aligned_changed = 0;
    framing_changed = 0;
    model_reset();

    // Reset from the random start state
    #1 rst_n = 1'b0;
    phy_rx_rst_n = 1'b0;
    #1 reset_start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    phy_rx_rst_n = 1'b1;
    model_reset();
    check_reset_values();
    check_settled("after the first reset");

    for (int round = 0; round < rounds; round++) begin
      case (round % 8)
        0: repair_cases();
        1: config_cases();
        2: late_answer_case(1'b1);
        3: rx_reset_case();
        4: late_answer_case(1'b0);
        5: full_reset_case();
        6: stale_tag_case();
        default: cause_storm();
      endcase
      // Cause events on and off, so that cleared causes are seen clear
      cause_per_mille = rnd(3) == 0 ? 0 : 1 + rnd(8);
      random_accesses(60);
      if (cause_per_mille == 0) begin
        idle(30);
        write_reg(A_CAUSE, 32'h3F, 4'h1);
        write_reg(A_IRQ_EN, rnd32(), 4'h1);
        read_reg(A_CAUSE);
      end
      if (rnd(4) == 0) phy_half = HALF - 4 + rnd(9);
    end
    check_settled("at the end");

    foreach (access_waits[w])
    $display("tb_lane_regs: %0d accesses with %0d wait states", access_waits[w], w);
    $display("tb_lane_regs: seed %0d, receive clock half period %0d against %0d", seed, phy_half,
             HALF);
    $display("tb_lane_regs: %0d reads of the receive half answered, %0d high words",
             phy_reads_done, high_reads);
    $display(
        "tb_lane_regs: %0d time-outs, %0d reads blocked, %0d late answers, %0d reads in reset, %0d cut by it",
        time_outs, blocked_reads, late_answers, reset_reads, reset_cut_reads);
    $display("tb_lane_regs: %0d reads completed as the receive half entered reset",
             reset_answered_reads);
    $display("tb_lane_regs: %0d reads in the first cycle after phy_rx_rst_n rose", release_reads);
    $display("tb_lane_regs: %0d reads and %0d accesses in the first cycle after a reset",
             first_cycle_reads, first_cycle_accesses);
    $display("tb_lane_regs: %0d answers with a stale tag refused", stale_tags);
    $display("tb_lane_regs: REPAIR %0d taken, %0d rejected; %0d records checked", repair_taken,
             repair_rejected, records_checked);
    $display("tb_lane_regs: causes checked set %0d, clear %0d; irq high at %0d reads", cause_ones,
             cause_zeros, irq_seen);

    check(time_outs >= 2 && blocked_reads > 0 && late_answers >= 2 && stale_tags > 0,
          "time-out cases not reached");
    check(
        reset_reads > 0 && reset_cut_reads > 0 && reset_answered_reads > 0 && release_reads > 0 &&
            first_cycle_reads > 0 && first_cycle_accesses > 0,
        "reset cases not reached");
    check(repair_taken > 0 && repair_rejected > 0 && records_checked > 0, "configuration cases");
    check(cause_ones > 0 && cause_zeros > 0 && irq_seen > 0, "cause cases not reached");
    check(phy_reads_done > 0 && high_reads > 0, "no read of the receive half answered");

    $display("tb_lane_regs: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
