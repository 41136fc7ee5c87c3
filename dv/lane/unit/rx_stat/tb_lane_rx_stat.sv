`timescale 1ns / 1ps

// Unit testbench of the receive statistics and configuration unit, with the
// register side modelled in a clock of its own
module tb_lane_rx_stat;

  localparam integer DATA_LANES = 32;
  localparam integer SPARE_LANES = 2;
  localparam integer AM_PERIOD = 64;
  localparam integer SKEW_WORDS = 4;
  localparam integer FIFO_DEPTH = 16;

  `include "acf_lane_defs.vh"

  localparam real REG_PERIOD = 2.777;
  // Events at the unit's inputs this many PHY cycles before a read's request
  // is first seen there must be in the answer
  localparam int READ_LAG = 10;
  localparam int HIST = 32;
  localparam int LANE_ITEMS = 3;
  localparam int RX_FIRST = PHYS_LANES * LANE_ITEMS;
  localparam int COUNTERS = RX_FIRST + 5;
  localparam longint unsigned LANE_MAX = 64'hFFFF_FFFF;
  localparam longint unsigned RX_MASK = 64'hFFFF_FFFF_FFFF;

  logic reg_clk = 1'b0;
  logic phy_clk = 1'b0;
  logic rst_n;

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
  logic rxs_cfg_valid;
  logic [TOL_W-1:0] rxs_sync_tol;
  logic [LOSS_W-1:0] rxs_loss_markers;
  logic [DATA_LANES-1:0] rxs_erase;
  logic rxs_restart;
  logic [PHYS_LANES-1:0] aln_locked;
  logic [PHYS_LANES*LABEL_W-1:0] aln_label;
  logic [PHYS_LANES*OFFSET_W-1:0] aln_offset;
  logic [PHYS_LANES*PRBS_ERR_W-1:0] aln_prbs_errs;
  logic [PHYS_LANES-1:0] aln_bad_marker;
  logic [PHYS_LANES-1:0] aln_loss;
  logic [PHYS_LANES-1:0] dsk_aligned;
  logic [PHYS_LANES-1:0] dsk_out_of_range;
  logic [PHYS_LANES*DELAY_W-1:0] dsk_delay;
  logic dsk_t_valid;
  logic dsk_lane_lost;
  logic dsk_skew_error;
  logic rmp_beat;
  logic [ERASED_W-1:0] rmp_erased;
  logic rmp_undecodable;
  logic rmp_no_framing;
  logic rmp_overflow;
  logic rmp_conflict;
  logic rmp_framing_lost;
  logic rmp_framing_source;
  logic rmp_framing_up;

  acf_lane_rx_stat #(
      .DATA_LANES (DATA_LANES),
      .SPARE_LANES(SPARE_LANES),
      .AM_PERIOD  (AM_PERIOD),
      .SKEW_WORDS (SKEW_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) dut (
      .clk(phy_clk),
      .rst_n(rst_n),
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
      .rxs_cfg_valid(rxs_cfg_valid),
      .rxs_sync_tol(rxs_sync_tol),
      .rxs_loss_markers(rxs_loss_markers),
      .rxs_erase(rxs_erase),
      .rxs_restart(rxs_restart),
      .aln_locked(aln_locked),
      .aln_label(aln_label),
      .aln_offset(aln_offset),
      .aln_prbs_errs(aln_prbs_errs),
      .aln_bad_marker(aln_bad_marker),
      .aln_loss(aln_loss),
      .dsk_aligned(dsk_aligned),
      .dsk_out_of_range(dsk_out_of_range),
      .dsk_delay(dsk_delay),
      .dsk_t_valid(dsk_t_valid),
      .dsk_lane_lost(dsk_lane_lost),
      .dsk_skew_error(dsk_skew_error),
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

  // Random source
  `include "acf_lane_unit_rng.svh"

  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endtask

  // Clocks: the PHY clock runs ppm faster than the register clock, from a
  // random phase. Edges are placed from each clock's start time.
  int  ppm;
  real phy_period;
  real phy_phase;
  bit  clocks_set = 1'b0;

  initial begin
    longint unsigned half_cycles;
    wait (clocks_set);
    half_cycles = 0;
    forever begin
      half_cycles++;
      #(REG_PERIOD * half_cycles / 2.0 - $realtime);
      reg_clk = ~reg_clk;
    end
  end

  initial begin
    longint unsigned half_cycles;
    wait (clocks_set);
    half_cycles = 0;
    #(phy_phase);
    forever begin
      half_cycles++;
      #(phy_phase + phy_period * half_cycles / 2.0 - $realtime);
      phy_clk = ~phy_clk;
    end
  end

  // Register side: two-flop synchronizers of the unit's toggles, and the
  // cause acknowledge, returned after a random extra hold so that events
  // merge
  logic cfg_ack_meta;
  logic cfg_ack_sync;
  logic rd_ack_meta;
  logic rd_ack_sync;
  logic [PHY_CAUSES-1:0] cause_meta;
  logic [PHY_CAUSES-1:0] cause_sync;
  int cause_hold[PHY_CAUSES];
  int cause_hold_max;

  always @(posedge reg_clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ack_meta <= 1'b0;
      cfg_ack_sync <= 1'b0;
      rd_ack_meta <= 1'b0;
      rd_ack_sync <= 1'b0;
      cause_meta <= '0;
      cause_sync <= '0;
      reg_cause_ack <= '0;
      for (int i = 0; i < PHY_CAUSES; i++) cause_hold[i] = 0;
    end else begin
      cfg_ack_meta <= rxs_cfg_ack;
      cfg_ack_sync <= cfg_ack_meta;
      rd_ack_meta  <= rxs_rd_ack;
      rd_ack_sync  <= rd_ack_meta;
      cause_meta   <= rxs_cause_req;
      cause_sync   <= cause_meta;
      for (int i = 0; i < PHY_CAUSES; i++) begin
        if (cause_sync[i] != reg_cause_ack[i]) begin
          if (cause_hold[i] == 0)
            cause_hold[i] = 1 + (cause_hold_max > 0 ? rnd(cause_hold_max) : 0);
          cause_hold[i]--;
          if (cause_hold[i] == 0) reg_cause_ack[i] <= cause_sync[i];
        end
      end
    end
  end

  // Reference counts: every event given to the unit since the start, a
  // short history of them by PHY cycle, and per counter the preset value and
  // the bounds on the count at which it was last cleared or preset
  longint unsigned total[COUNTERS];
  longint unsigned hist[HIST][COUNTERS];
  longint unsigned base_lo[COUNTERS];
  longint unsigned base_hi[COUNTERS];
  longint unsigned preset[COUNTERS];
  int phy_edge;
  int base_fill_edge;

  // PHY-side monitor state
  logic rd_req_seen;
  logic rd_ack_seen;
  logic cfg_ack_seen;
  logic [PHY_CAUSES-1:0] cause_req_seen;
  int rd_first_edge;
  logic status_aligned_next;
  logic status_framing_next;
  int cause_open[PHY_CAUSES];
  bit cause_prev_event[PHY_CAUSES];
  int cause_events[PHY_CAUSES];
  int cause_toggles[PHY_CAUSES];
  int answers;
  int restarts;
  int restarts_wanted;
  int saturated_answers;
  int wrapped_answers;
  int zero_answers;
  bit was_in_reset;

  // Stimulus controls
  bit quiet;
  bit storm;
  bit read_busy;

  localparam int STATE_W_TB = LS_DELAY_LO + DELAY_W;

  function automatic logic [STATE_W_TB-1:0] state_word(int lane);
    logic [STATE_W_TB-1:0] word;
    word = '0;
    word[LS_LOCKED] = aln_locked[lane];
    word[LS_ALIGNED] = dsk_aligned[lane];
    word[LS_OUT_OF_RANGE] = dsk_out_of_range[lane];
    word[LS_LABEL_LO+:LABEL_W] = aln_label[lane*LABEL_W+:LABEL_W];
    word[LS_OFFSET_LO+:OFFSET_W] = aln_offset[lane*OFFSET_W+:OFFSET_W];
    word[LS_DELAY_LO+:DELAY_W] = dsk_delay[lane*DELAY_W+:DELAY_W];
    return word;
  endfunction

  // Events that the unit samples at this edge
  task automatic count_events();
    for (int lane = 0; lane < PHYS_LANES; lane++) begin
      total[lane*LANE_ITEMS] += aln_prbs_errs[lane*PRBS_ERR_W+:PRBS_ERR_W];
      total[lane*LANE_ITEMS+1] += aln_bad_marker[lane];
      total[lane*LANE_ITEMS+2] += aln_loss[lane];
    end
    total[RX_FIRST+0] += rmp_beat;
    if (rmp_beat) total[RX_FIRST+1] += rmp_erased;
    total[RX_FIRST+2] += rmp_undecodable;
    total[RX_FIRST+3] += rmp_no_framing;
    total[RX_FIRST+4] += rmp_overflow;
  endtask

  function automatic bit cause_input(int cause);
    case (cause)
      CAUSE_LANE_LOST: return dsk_lane_lost;
      CAUSE_SKEW: return dsk_skew_error;
      CAUSE_CONFLICT: return rmp_conflict;
      CAUSE_FRAMING_LOST: return rmp_framing_lost;
      default: return rmp_overflow;
    endcase
  endfunction

  // The answer to a read of item and lane, against the counts between the
  // read's bound and now
  task automatic check_answer(logic [RD_TAG_W-1:0] tag, logic [RD_DATA_W-1:0] value);
    int item;
    int lane;
    int counter;
    longint unsigned events_lo;
    longint unsigned events_hi;
    longint unsigned total_lo;
    longint unsigned low;
    longint unsigned high;

    item = int'(tag[RD_TAG_W-1-:RD_ITEM_W]);
    lane = int'(tag[1+:LANE_IDX_W]);
    checks++;
    answers++;
    counter = -1;
    if (item <= int'(RD_LANE_LOSSES) && lane >= PHYS_LANES || item > int'(RD_OVERFLOWS)) begin
      zero_answers++;
      if (value !== '0)
        fail($sformatf("item %0d lane %0d read 0x%0h, zero expected", item, lane, value));
      return;
    end
    if (item == int'(RD_LANE_STATE)) begin
      if (value !== RD_DATA_W'(state_word(lane)))
        fail($sformatf("lane %0d state 0x%0h, 0x%0h expected", lane, value, state_word(lane)));
      return;
    end
    if (item <= int'(RD_LANE_LOSSES)) counter = lane * LANE_ITEMS + item - int'(RD_LANE_PRBS);
    else counter = RX_FIRST + item - int'(RD_BEATS);

    total_lo = hist[(rd_first_edge-READ_LAG)%HIST][counter];
    events_lo = total_lo > base_hi[counter] ? total_lo - base_hi[counter] : 0;
    events_hi = total[counter] - base_lo[counter];
    low = preset[counter] + events_lo;
    high = preset[counter] + events_hi;
    if (counter < RX_FIRST) begin
      if (low > LANE_MAX) low = LANE_MAX;
      if (high > LANE_MAX) high = LANE_MAX;
      if (value == RD_DATA_W'(LANE_MAX)) saturated_answers++;
      if (value < low || value > high)
        fail($sformatf(
             "item %0d lane %0d read %0d, %0d to %0d expected", item, lane, value, low, high));
    end else begin
      if (high > RX_MASK) wrapped_answers++;
      if (((longint'(value) - low) & RX_MASK) > high - low)
        fail($sformatf(
             "item %0d read %0d, %0d to %0d expected (modulo 2^48)",
             item,
             value,
             low & RX_MASK,
             high & RX_MASK
             ));
    end
  endtask

  // PHY side: monitor, then the stimulus for the next cycle
  always @(posedge phy_clk) begin
    if (!rst_n) begin
      phy_edge++;
      for (int n = 0; n < COUNTERS; n++) hist[phy_edge%HIST][n] = total[n];
      was_in_reset = 1'b1;
    end else begin
      phy_edge++;
      count_events();
      for (int n = 0; n < COUNTERS; n++) hist[phy_edge%HIST][n] = total[n];

      if (phy_edge == base_fill_edge) for (int n = 0; n < COUNTERS; n++) base_hi[n] = total[n];

      // Reads
      if (reg_rd_req !== rd_req_seen) begin
        rd_req_seen   = reg_rd_req;
        rd_first_edge = phy_edge;
      end
      if (rxs_rd_ack !== rd_ack_seen) begin
        rd_ack_seen = rxs_rd_ack;
        checks++;
        if (rxs_rd_ack !== reg_rd_req) fail("answer toggle without a request");
        if (rxs_rd_tag !== reg_rd_tag)
          fail($sformatf("answer tag 0x%0h, request tag 0x%0h", rxs_rd_tag, reg_rd_tag));
        check_answer(reg_rd_tag, rxs_rd_data);
      end

      // Configuration records, taken at the edge before this one
      if (rxs_cfg_ack !== cfg_ack_seen) begin
        cfg_ack_seen = rxs_cfg_ack;
        checks++;
        if (rxs_cfg_ack !== reg_cfg_req) fail("configuration acknowledge without a request");
        if (rxs_cfg_valid !== 1'b1) fail("rxs_cfg_valid low after a record");
        if (rxs_erase !== reg_cfg_data[CFG_ERASE_LO+:DATA_LANES] ||
            rxs_sync_tol !== reg_cfg_data[CFG_TOL_LO+:TOL_W] ||
            rxs_loss_markers !== reg_cfg_data[CFG_LOSS_LO+:LOSS_W])
          fail("configuration outputs differ from the record");
        if (rxs_restart !== reg_cfg_data[CFG_RESTART])
          fail($sformatf(
               "rxs_restart %b for a record with restart %b", rxs_restart, reg_cfg_data[CFG_RESTART]
               ));
        if (reg_cfg_data[CFG_CLEAR]) begin
          for (int n = 0; n < COUNTERS; n++) begin
            base_lo[n] = hist[(phy_edge-4)%HIST][n];
            base_hi[n] = ~64'd0;
            preset[n]  = 0;
          end
          base_fill_edge = phy_edge + 3;
        end
      end else if (rxs_restart !== 1'b0) begin
        fail("rxs_restart without a record");
      end
      if (rxs_restart === 1'b1) restarts++;

      // Causes: a toggle sent at the edge before this one covers the events
      // up to the edge before it, never none, and an event at its own edge
      // waits for the next toggle
      for (int i = 0; i < PHY_CAUSES; i++) begin
        bit event_now;
        event_now = cause_input(i);
        if (rxs_cause_req[i] !== cause_req_seen[i]) begin
          cause_req_seen[i] = rxs_cause_req[i];
          cause_toggles[i]++;
          checks++;
          if (cause_open[i] - int'(cause_prev_event[i]) <= 0)
            fail($sformatf("cause %0d sent with no event", i));
          cause_open[i] = int'(cause_prev_event[i]);
        end
        cause_open[i] += int'(event_now);
        cause_events[i] += int'(event_now);
        cause_prev_event[i] = event_now;
      end

      // Status levels, one cycle behind their inputs
      if (!was_in_reset) begin
        checks++;
        if (rxs_aligned !== status_aligned_next || rxs_framing_up !== status_framing_next)
          fail("status levels differ from their inputs of the cycle before");
      end
      was_in_reset = 1'b0;
    end
    status_aligned_next = dsk_t_valid & rmp_framing_source;
    status_framing_next = rmp_framing_up;

    drive_phy_inputs();
  end

  // Events for the next cycle. Lane state stays put while a read is under
  // way, so that its answer is known.
  task automatic drive_phy_inputs();
    bit active;
    int rate;
    active = rst_n && !quiet;
    rate   = storm ? 30 : 3;
    for (int lane = 0; lane < PHYS_LANES; lane++) begin
      aln_prbs_errs[lane*PRBS_ERR_W+:PRBS_ERR_W] <= (active && rnd(
          100
      ) < 10) ? PRBS_ERR_W'(1 + rnd(
          LANE_W
      )) : '0;
      aln_bad_marker[lane] <= active && rnd(100) < 2;
      aln_loss[lane] <= active && rnd(200) < 1;
    end
    rmp_beat <= active && rnd(100) < 60;
    rmp_erased <= ERASED_W'(rnd(3) == 0 ? rnd(DATA_LANES + 1) : 0);
    rmp_undecodable <= active && rnd(100) < 2;
    rmp_no_framing <= active && rnd(100) < 10;
    rmp_overflow <= active && rnd(100) < rate;
    dsk_lane_lost <= active && rnd(100) < rate;
    dsk_skew_error <= active && rnd(100) < rate / 2 + 1;
    rmp_conflict <= active && rnd(100) < rate / 3 + 1;
    rmp_framing_lost <= active && rnd(100) < rate;
    if (rnd(50) == 0) begin
      dsk_t_valid <= rnd(2);
      rmp_framing_source <= rnd(2);
      rmp_framing_up <= rnd(2);
    end
    if (!read_busy && rnd(20) == 0) begin
      int lane;
      lane = rnd(PHYS_LANES);
      aln_locked[lane] <= rnd(2);
      dsk_aligned[lane] <= rnd(2);
      dsk_out_of_range[lane] <= rnd(2);
      aln_label[lane*LABEL_W+:LABEL_W] <= LABEL_W'(rnd(64));
      aln_offset[lane*OFFSET_W+:OFFSET_W] <= OFFSET_W'(rnd(LANE_W));
      dsk_delay[lane*DELAY_W+:DELAY_W] <= DELAY_W'(rnd(DELAY_STAGES));
    end
  endtask

  // Register side operations
  task automatic send_record(logic [CFG_W-1:0] record);
    int cycles;
    @(posedge reg_clk);
    reg_cfg_data <= record;
    reg_cfg_req  <= ~reg_cfg_req;
    if (record[CFG_RESTART]) restarts_wanted++;
    @(posedge reg_clk);
    cycles = 0;
    while (cfg_ack_sync !== reg_cfg_req && cycles < 100) begin
      @(posedge reg_clk);
      cycles++;
    end
    checks++;
    if (cfg_ack_sync !== reg_cfg_req) fail("configuration record never acknowledged");
    repeat (4) @(posedge reg_clk);
  endtask

  logic rd_sequence;

  task automatic read_item(int item, int lane);
    int cycles;
    logic [RD_TAG_W-1:0] tag;
    tag = {RD_ITEM_W'(item), LANE_IDX_W'(lane), rd_sequence};
    rd_sequence = ~rd_sequence;
    @(posedge reg_clk);
    read_busy = 1'b1;
    reg_rd_tag <= tag;
    reg_rd_req <= ~reg_rd_req;
    @(posedge reg_clk);
    cycles = 0;
    while (rd_ack_sync !== reg_rd_req && cycles < 100) begin
      @(posedge reg_clk);
      cycles++;
    end
    checks++;
    if (rd_ack_sync !== reg_rd_req)
      fail($sformatf("read of item %0d lane %0d never answered", item, lane));
    else if (rxs_rd_tag !== tag) fail("answer matched with another tag");
    read_busy = 1'b0;
    @(posedge reg_clk);
  endtask

  function automatic logic [CFG_W-1:0] random_record(bit restart, bit clear);
    logic [CFG_W-1:0] record;
    record = '0;
    record[CFG_ERASE_LO+:DATA_LANES] = rnd32();
    record[CFG_TOL_LO+:TOL_W] = TOL_W'(rnd(8));
    record[CFG_LOSS_LO+:LOSS_W] = LOSS_W'(rnd(8));
    record[CFG_RESTART] = restart;
    record[CFG_CLEAR] = clear;
    return record;
  endfunction

  task automatic random_reads(int count);
    for (int i = 0; i < count; i++) begin
      int item;
      int lane;
      item = rnd(10) == 0 ? 9 + rnd(7) : rnd(9);
      lane = rnd(8) == 0 ? PHYS_LANES + rnd(64 - PHYS_LANES) : rnd(PHYS_LANES);
      read_item(item, lane);
      if (rnd(8) == 0) send_record(random_record(rnd(4) == 0, rnd(6) == 0));
      repeat (rnd(6)) @(posedge reg_clk);
    end
  endtask

  task automatic read_all();
    for (int lane = 0; lane < PHYS_LANES; lane++)
      for (int item = int'(RD_LANE_STATE); item <= int'(RD_LANE_LOSSES); item++)
        read_item(item, lane);
    for (int item = int'(RD_BEATS); item <= int'(RD_OVERFLOWS); item++) read_item(item, 0);
  endtask

  task automatic preset_one(int counter, longint unsigned value);
    preset[counter]  = value;
    base_lo[counter] = total[counter];
    base_hi[counter] = total[counter];
  endtask

  // Counters set near their limits while no event flows
  task automatic preset_counters();
    quiet = 1'b1;
    repeat (6) @(posedge phy_clk);
    @(negedge phy_clk);
    dut.g_lane[3].rxs_prbs_cnt_q = 32'hFFFF_FFF0;
    dut.g_lane[34].rxs_loss_cnt_q = 32'hFFFF_FFFF;
    dut.g_lane[0].rxs_bad_marker_cnt_q = 32'hFFFF_FFFE;
    dut.rxs_rx_cnt_q[0*RX_CNT_W+:RX_CNT_W] = 48'hFFFF_FFFF_FF9C;
    dut.rxs_rx_cnt_q[1*RX_CNT_W+:RX_CNT_W] = 48'hFFFF_FFFF_FDA8;
    preset_one(3 * LANE_ITEMS, 32'hFFFF_FFF0);
    preset_one(34 * LANE_ITEMS + 2, 32'hFFFF_FFFF);
    preset_one(0 * LANE_ITEMS + 1, 32'hFFFF_FFFE);
    preset_one(RX_FIRST + 0, 48'hFFFF_FFFF_FF9C);
    preset_one(RX_FIRST + 1, 48'hFFFF_FFFF_FDA8);
    quiet = 1'b0;
  endtask

  // Reset of the PHY side, with the register side's handshake state
  task automatic phy_reset();
    quiet = 1'b1;
    repeat (3) @(posedge phy_clk);
    #((1 + rnd(2776)) * 0.001);
    rst_n = 1'b0;
    #0.001;
    checks++;
    if (rxs_cfg_valid !== 1'b0 || rxs_sync_tol !== SYNC_TOLERANCE_RESET ||
        rxs_loss_markers !== LOSS_MARKERS_RESET || rxs_erase !== '0 || rxs_restart !== 1'b0 ||
        rxs_rd_ack !== 1'b0 || rxs_cfg_ack !== 1'b0 || rxs_cause_req !== '0)
      fail("outputs not at their reset values in reset");
    reg_cfg_req = 1'b0;
    reg_rd_req = 1'b0;
    rd_req_seen = 1'b0;
    rd_ack_seen = 1'b0;
    cfg_ack_seen = 1'b0;
    cause_req_seen = '0;
    for (int i = 0; i < PHY_CAUSES; i++) begin
      cause_open[i] = 0;
      cause_prev_event[i] = 1'b0;
    end
    for (int n = 0; n < COUNTERS; n++) begin
      base_lo[n] = total[n];
      base_hi[n] = total[n];
      preset[n]  = 0;
    end
    repeat (2 + rnd(5)) @(posedge phy_clk);
    rst_n <= 1'b1;
    quiet = 1'b0;
  endtask

  initial begin
    int seed;
    int rounds;
    int merged;

    // The reset falls after time 0, so that a random start state is reset at
    // once rather than at the first clock edge
    rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    rng_state = 32'h5851_f42d ^ (seed * 32'h0101_0101 + 1);
    errors = 0;
    checks = 0;
    phy_edge = 0;
    base_fill_edge = -1;
    answers = 0;
    restarts = 0;
    restarts_wanted = 0;
    saturated_answers = 0;
    wrapped_answers = 0;
    zero_answers = 0;
    quiet = 1'b0;
    storm = 1'b0;
    read_busy = 1'b0;
    rd_sequence = 1'b0;
    cause_hold_max = 0;
    rd_req_seen = 1'b0;
    rd_ack_seen = 1'b0;
    cfg_ack_seen = 1'b0;
    cause_req_seen = '0;
    status_aligned_next = 1'b0;
    status_framing_next = 1'b0;
    was_in_reset = 1'b1;
    for (int n = 0; n < COUNTERS; n++) begin
      total[n]   = 0;
      base_lo[n] = 0;
      base_hi[n] = 0;
      preset[n]  = 0;
      for (int h = 0; h < HIST; h++) hist[h][n] = 0;
    end
    for (int i = 0; i < PHY_CAUSES; i++) begin
      cause_open[i] = 0;
      cause_prev_event[i] = 1'b0;
      cause_events[i] = 0;
      cause_toggles[i] = 0;
    end
    reg_cfg_req = 1'b0;
    reg_cfg_data = '0;
    reg_rd_req = 1'b0;
    reg_rd_tag = '0;
    aln_locked = '0;
    aln_label = '0;
    aln_offset = '0;
    aln_prbs_errs = '0;
    aln_bad_marker = '0;
    aln_loss = '0;
    dsk_aligned = '0;
    dsk_out_of_range = '0;
    dsk_delay = '0;
    dsk_t_valid = 1'b0;
    dsk_lane_lost = 1'b0;
    dsk_skew_error = 1'b0;
    rmp_beat = 1'b0;
    rmp_erased = '0;
    rmp_undecodable = 1'b0;
    rmp_no_framing = 1'b0;
    rmp_overflow = 1'b0;
    rmp_conflict = 1'b0;
    rmp_framing_lost = 1'b0;
    rmp_framing_source = 1'b0;
    rmp_framing_up = 1'b0;

    phy_period = REG_PERIOD / (1.0 + ppm * 1.0e-6);
    phy_phase = (rnd32() % 1000000) * 1.0e-6 * phy_period;
    $display("tb_lane_rx_stat: seed %0d, PHY clock %0d ppm (phase %.0f ps), %0d rounds", seed, ppm,
             phy_phase * 1000.0, rounds);
    clocks_set = 1'b1;

    // Reset values until the first record
    repeat (4) @(posedge phy_clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge reg_clk);
    checks++;
    if (rxs_cfg_valid !== 1'b0 || rxs_sync_tol !== SYNC_TOLERANCE_RESET ||
        rxs_loss_markers !== LOSS_MARKERS_RESET || rxs_erase !== '0)
      fail("configuration outputs not at their reset values before the first record");
    read_item(int'(RD_BEATS), 0);
    send_record(random_record(1'b0, 1'b0));

    // Reads and records under traffic, with slow cause acknowledges
    cause_hold_max = 40;
    random_reads(rounds);
    storm = 1'b1;
    random_reads(rounds / 4);
    storm = 1'b0;
    cause_hold_max = 0;

    // Saturation and wrapping
    preset_counters();
    repeat (400) @(posedge reg_clk);
    read_item(int'(RD_LANE_PRBS), 3);
    read_item(int'(RD_LANE_LOSSES), 34);
    read_item(int'(RD_LANE_BAD_MARKERS), 0);
    read_item(int'(RD_BEATS), 0);
    read_item(int'(RD_ERASED), 0);
    random_reads(rounds / 4);

    // Reset of the PHY side in mid-traffic, then a record and a read in the
    // first register cycle after it
    phy_reset();
    send_record(random_record(1'b1, 1'b0));
    read_item(int'(RD_BEATS), 0);
    random_reads(rounds / 4);
    send_record(random_record(1'b0, 1'b1));
    random_reads(rounds / 4);

    // Quiet end: every cause sent, and every counter exact
    quiet = 1'b1;
    repeat (200) @(posedge reg_clk);
    read_all();

    merged = 0;
    for (int i = 0; i < PHY_CAUSES; i++) begin
      checks++;
      if (cause_open[i] != 0) fail($sformatf("cause %0d has events never sent", i));
      if (dut.rxs_cause_pending_q[i] !== 1'b0) fail($sformatf("cause %0d still pending", i));
      if (cause_events[i] > cause_toggles[i]) merged++;
      $display("tb_lane_rx_stat: cause %0d, %0d events in %0d toggles", i, cause_events[i],
               cause_toggles[i]);
    end
    $display(
        "tb_lane_rx_stat: %0d answers (%0d zero, %0d saturated, %0d past the wrap), %0d restarts",
        answers, zero_answers, saturated_answers, wrapped_answers, restarts);
    checks++;
    if (merged == 0) fail("no cause events merged");
    checks++;
    if (saturated_answers < 3 || wrapped_answers < 2) fail("saturation or wrap never read");
    checks++;
    if (zero_answers == 0) fail("no read of an out-of-range select");
    checks++;
    if (restarts != restarts_wanted)
      fail($sformatf("%0d restart pulses for %0d records with restart", restarts, restarts_wanted));

    $display("tb_lane_rx_stat: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
