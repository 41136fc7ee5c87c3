// Unit testbench of the link transmit scheduler
`timescale 1ns / 1ps
module tb_link_tx_sched;

`ifdef TB_FORMAL
  localparam integer LINE_W = 32;
  localparam integer FLIT_BEATS = 2;
  localparam integer SEQ_W = 4;
  localparam integer TX_FLITS = 4;
  localparam integer RX_FLITS = 4;
  localparam integer CRC_W = 8;
  localparam [63:0] CRC_POLY = 64'h07;
  localparam string SIZE_NAME = "formal";
  localparam integer RANDOM_CYCLES = 80000;
`else
  localparam integer LINE_W = 320;
  localparam integer FLIT_BEATS = 8;
  localparam integer SEQ_W = 10;
  localparam integer TX_FLITS = 128;
  localparam integer RX_FLITS = 64;
  localparam integer CRC_W = 64;
  localparam [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
  localparam string SIZE_NAME = "default";
  localparam integer RANDOM_CYCLES = 120000;
`endif

  `include "acf_link_defs.vh"

  localparam integer MESSAGE_W = FLIT_W - CRC_W;
  localparam integer HIST = 1024;
  localparam integer ERROR_PRINTS = 20;

  // Slot kinds of the reference model
  localparam integer K_INIT = 0;
  localparam integer K_NOP = 1;
  localparam integer K_NEW = 2;
  localparam integer K_REPLAY = 3;

  // Counter events checked against their port cycle
  localparam integer E_PAYLOAD = 0;
  localparam integer E_NOP = 1;
  localparam integer E_REPLAY = 2;
  localparam integer E_REQ_SEL = 3;
  localparam integer E_REQ_GBN = 4;
  localparam integer E_DROP = 5;
  localparam integer E_EXPIRY = 6;
  localparam integer E_COUNT = 7;

  typedef struct {
    int kind;
    logic [SEQ_W-1:0] seq;
  } slot_t;

  typedef struct {
    logic kind;
    logic [SEQ_W-1:0] seq;
  } req_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Unit ports
  wire line_tx_valid;
  logic line_tx_ready;
  wire line_tx_sof;
  wire [LINE_W-1:0] line_tx_data;
  logic [SEQ_W-1:0] txb_wr_seq;
  logic txb_take_last;
  logic [SEQ_W-1:0] txb_base_seq;
  logic txb_ack_moved;
  logic [LINE_W-1:0] txb_rd_data;
  wire sch_rd_valid;
  wire [SEQ_W-1:0] sch_rd_seq;
  wire [BEAT_W-1:0] sch_rd_beat;
  wire [SEQ_W-1:0] sch_send_seq;
  wire sch_hold_valid;
  wire [SEQ_W-1:0] sch_hold_seq;
  logic [SEQ_W-1:0] rxo_ack;
  logic rxo_req_valid;
  logic rxo_req_kind;
  logic [SEQ_W-1:0] rxo_req_seq;
  wire sch_req_taken;
  logic rxo_link_up;
  logic rxo_init_seen;
  logic rxo_peer_ack_valid;
  logic [SEQ_W-1:0] rxo_peer_ack;
  logic rxo_peer_req_valid;
  logic rxo_peer_req_kind;
  logic [SEQ_W-1:0] rxo_peer_req_seq;
  logic [TIMER_W-1:0] cfg_replay_timeout;
  logic [LIMIT_W-1:0] cfg_replay_limit;
  logic reg_retrain_clear;
  wire sch_retrain;
  wire sch_ev_payload;
  wire sch_ev_nop;
  wire sch_ev_replay;
  wire sch_ev_req_sel;
  wire sch_ev_req_gbn;
  wire sch_ev_req_drop;
  wire sch_ev_expiry;

  acf_link_tx_sched #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .line_tx_valid(line_tx_valid),
      .line_tx_ready(line_tx_ready),
      .line_tx_sof(line_tx_sof),
      .line_tx_data(line_tx_data),
      .txb_wr_seq(txb_wr_seq),
      .txb_take_last(txb_take_last),
      .txb_base_seq(txb_base_seq),
      .txb_ack_moved(txb_ack_moved),
      .txb_rd_data(txb_rd_data),
      .sch_rd_valid(sch_rd_valid),
      .sch_rd_seq(sch_rd_seq),
      .sch_rd_beat(sch_rd_beat),
      .sch_send_seq(sch_send_seq),
      .sch_hold_valid(sch_hold_valid),
      .sch_hold_seq(sch_hold_seq),
      .rxo_ack(rxo_ack),
      .rxo_req_valid(rxo_req_valid),
      .rxo_req_kind(rxo_req_kind),
      .rxo_req_seq(rxo_req_seq),
      .sch_req_taken(sch_req_taken),
      .rxo_link_up(rxo_link_up),
      .rxo_init_seen(rxo_init_seen),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .rxo_peer_req_valid(rxo_peer_req_valid),
      .rxo_peer_req_kind(rxo_peer_req_kind),
      .rxo_peer_req_seq(rxo_peer_req_seq),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_replay_limit(cfg_replay_limit),
      .reg_retrain_clear(reg_retrain_clear),
      .sch_retrain(sch_retrain),
      .sch_ev_payload(sch_ev_payload),
      .sch_ev_nop(sch_ev_nop),
      .sch_ev_replay(sch_ev_replay),
      .sch_ev_req_sel(sch_ev_req_sel),
      .sch_ev_req_gbn(sch_ev_req_gbn),
      .sch_ev_req_drop(sch_ev_req_drop),
      .sch_ev_expiry(sch_ev_expiry)
  );

  // Results
  int cyc = 0;
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= ERROR_PRINTS) $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // Random numbers from the seed, the same in every simulator
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(input int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic logic [LINE_W-1:0] random_beat();
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W; i += 32) value[i+:32] = rnd();
    return value;
  endfunction

  function automatic logic [SEQ_W-1:0] seq_dist(input logic [SEQ_W-1:0] a,
                                                input logic [SEQ_W-1:0] b);
    return a - b;
  endfunction

  // Reference CRC, bit by bit over the message bytes
  function automatic logic [CRC_W-1:0] crc_ref(input logic [FLIT_W-1:0] message, input int bits);
    logic [CRC_W-1:0] state = {CRC_W{1'b1}};
    for (int k = 0; k < bits / 8; k++) begin
      for (int i = 7; i >= 0; i--) begin
        bit feedback = state[CRC_W-1] ^ message[8*k+i];
        state = {state[CRC_W-2:0], 1'b0};
        if (feedback) state ^= CRC_POLY[CRC_W-1:0];
      end
    end
    return ~state;
  endfunction

  // Test knobs, set by the phase sequence
  int k_ready = 100;
  int k_in = 0;
  bit k_single = 0;
  int k_ack = 0;
  bit k_ack_hold = 0;
  int k_peer_req = 0;
  int k_gbn_repeat = 0;
  bit k_peer_sel_only = 0;
  int k_req = 0;
  bit k_link_up = 0;
  bit k_init_seen = 0;
  bit k_clear_high = 0;
  int k_clear = 0;
  bit k_measure = 0;

  // Transmit buffer model
  logic [LINE_W-1:0] mem[TX_ROWS];
  logic [LINE_W-1:0] flit_data[SEQ_NUMS][FLIT_BEATS];
  bit sent_once[SEQ_NUMS];
  int last_in_cycle[SEQ_NUMS];
  logic [SEQ_W-1:0] e_wr;
  logic [SEQ_W-1:0] e_base;
  logic [BEAT_W-1:0] e_wr_beat;
  bit e_ready;
  bit e_take_last;
  bit in_valid;
  logic [LINE_W-1:0] in_data;
  logic [LINE_W-1:0] rd_stage;
  logic [SEQ_W-1:0] line_next;
  int single_gap;

  // Receive order model
  req_t pend[$];
  req_t taken[$];
  bit req_stale;
  bit req_show;
  logic [SEQ_W-1:0] ack_hist[HIST];
  bit init_hist[HIST];
  int req_wait;

  // Line monitor
  logic [LINE_W-1:0] mon_beats[FLIT_BEATS];
  int mon_beat;
  int mon_appear;
  bit prev_valid;
  bit prev_take;
  bit seen_valid;
  int take_hist[8];
  int take_count;
  int mon_built;

  // Reference model of the slot rules
  slot_t expect_slots[$];
  logic [SEQ_W-1:0] queue[$];
  bit m_gbn;
  logic [SEQ_W-1:0] m_gbn_ptr;
  logic [SEQ_W-1:0] m_gbn_start;
  logic [SEQ_W-1:0] m_send;
  int m_timer;
  int m_run;
  bit m_retrain;

  // Event windows
  int expect_count[E_COUNT];
  int seen_count[E_COUNT];
  int expect_hist[E_COUNT][HIST];

  // Coverage of the rules
  int cov_init;
  int cov_nop;
  int cov_new;
  int cov_replay;
  int cov_sel_push;
  int cov_sel_full;
  int cov_sel_merge;
  int cov_gbn_start;
  int cov_gbn_ignored;
  int cov_drop_window;
  int cov_stale_skip;
  int cov_gbn_skip;
  int cov_expiry;
  int cov_retrain_set;
  int cov_set_over_clear;
  int cov_released_reading;
  int cov_req_sent;
  int cov_backpressure;

  // Latency from the last protocol beat to the first line beat
  int lat_min = 1 << 30;
  int lat_max = 0;
  int lat_count = 0;

  task automatic clear_state();
    e_wr = '0;
    e_base = '0;
    e_wr_beat = '0;
    e_ready = 1'b0;
    e_take_last = 1'b0;
    line_next = '0;
    single_gap = 0;
    for (int s = 0; s < SEQ_NUMS; s++) sent_once[s] = 1'b1;
    pend.delete();
    taken.delete();
    req_stale  = 1'b0;
    req_show   = 1'b1;
    req_wait   = 0;
    mon_beat   = 0;
    take_count = 0;
    prev_valid = 1'b0;
    prev_take  = 1'b0;
    seen_valid = 1'b0;
    expect_slots.delete();
    queue.delete();
    m_gbn = 1'b0;
    m_gbn_ptr = '0;
    m_gbn_start = '0;
    m_send = '0;
    m_timer = 0;
    m_run = 0;
    m_retrain = 1'b0;
    for (int e = 0; e < E_COUNT; e++) begin
      expect_count[e] = 0;
      seen_count[e]   = 0;
      for (int h = 0; h < HIST; h++) expect_hist[e][h] = 0;
    end
  endtask

  // Inputs in reset
  task automatic drive_reset();
    line_tx_ready <= 1'b0;
    txb_wr_seq <= '0;
    txb_take_last <= 1'b0;
    txb_base_seq <= '0;
    txb_ack_moved <= 1'b0;
    txb_rd_data <= '0;
    rxo_ack <= {SEQ_W{1'b1}};
    rxo_req_valid <= 1'b0;
    rxo_req_kind <= 1'b0;
    rxo_req_seq <= '0;
    rxo_link_up <= 1'b0;
    rxo_init_seen <= 1'b0;
    rxo_peer_ack_valid <= 1'b0;
    rxo_peer_ack <= '0;
    rxo_peer_req_valid <= 1'b0;
    rxo_peer_req_kind <= 1'b0;
    rxo_peer_req_seq <= '0;
    reg_retrain_clear <= 1'b0;
    in_valid <= 1'b0;
  endtask

  // Line beats: framing, stability and the flit checks
  task automatic monitor_line();
    bit take = line_tx_valid && line_tx_ready;
    bit fresh = !prev_valid || prev_take;

    if (seen_valid) check(line_tx_valid, "line_tx_valid dropped after the line started");
    if (line_tx_valid) seen_valid = 1'b1;
    // Beat 0 was issued after the beat five ahead of it left, so its header
    // was built after that and before the beat appeared
    if (line_tx_valid && fresh && line_tx_sof) begin
      mon_appear = cyc;
      mon_built  = (take_count >= 5) ? take_hist[(take_count-5)%8] + 1 : 1;
      check_fresh_header(line_tx_data[HDR_W-1:0]);
    end
    if (line_tx_valid && !line_tx_ready) cov_backpressure++;

    if (take) begin
      take_hist[take_count%8] = cyc;
      take_count++;
      check(line_tx_sof == (mon_beat == 0), $sformatf("SOF %0b on beat %0d", line_tx_sof, mon_beat
            ));
      mon_beats[mon_beat] = line_tx_data;
      if (mon_beat == 0) beat0_events();
      mon_beat++;
      if (mon_beat == FLIT_BEATS) begin
        check_flit();
        mon_beat = 0;
      end
    end
    prev_valid = line_tx_valid;
    prev_take  = take;
  endtask

  // Events of a flit are due from the cycle its beat 0 is taken
  task automatic beat0_events();
    logic [HDR_W-1:0] header = mon_beats[0][HDR_W-1:0];
    logic [HDR_TYPE_W-1:0] kind = header[HDR_TYPE+:HDR_TYPE_W];
    logic [SEQ_W-1:0] seq = header[HDR_SEQ+:SEQ_W];
    if (kind == TYPE_PAYLOAD) begin
      if (!sent_once[seq]) expect_count[E_PAYLOAD]++;
      else expect_count[E_REPLAY]++;
    end else expect_count[E_NOP]++;
    if (kind != TYPE_INIT && header[HDR_REQ_VALID]) begin
      if (header[HDR_REQ_KIND]) expect_count[E_REQ_GBN]++;
      else expect_count[E_REQ_SEL]++;
    end
  endtask

  function automatic bit ack_seen(input logic [SEQ_W-1:0] value, input int from, input int upto);
    if (upto - from >= HIST) return 1'b1;
    for (int c = from; c <= upto; c++) if (c > 0 && ack_hist[c%HIST] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit init_seen_seen(input bit value, input int from, input int upto);
    if (upto - from >= HIST) return 1'b1;
    for (int c = from; c <= upto; c++) if (c > 0 && init_hist[c%HIST] == value) return 1'b1;
    return 1'b0;
  endfunction

  // The ack and init_seen of a header are values the receive half showed
  // between the beat's issue and its appearance on the line
  task automatic check_fresh_header(input logic [HDR_W-1:0] header);
    logic [SEQ_W-1:0] ack = header[HDR_ACK+:SEQ_W];
    if (header[HDR_TYPE+:HDR_TYPE_W] == TYPE_INIT)
      check(init_seen_seen(header[HDR_INIT_SEEN], mon_built, mon_appear - 1),
            "INIT init_seen not current");
    else
      check(ack_seen(ack, mon_built, mon_appear - 1), $sformatf(
            "ack %0d not a current rxo_ack (cycles %0d to %0d)", ack, mon_built, mon_appear - 1));
  endtask

  task automatic check_flit();
    logic [FLIT_W-1:0] flit;
    logic [HDR_W-1:0] header;
    logic [HDR_TYPE_W-1:0] kind;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] ack;
    logic [SEQ_W-1:0] req_seq;
    slot_t want;
    bit body_ok = 1'b1;

    for (int b = 0; b < FLIT_BEATS; b++) flit[b*LINE_W+:LINE_W] = mon_beats[b];
    header = flit[HDR_W-1:0];
    kind = header[HDR_TYPE+:HDR_TYPE_W];
    seq = header[HDR_SEQ+:SEQ_W];
    ack = header[HDR_ACK+:SEQ_W];
    req_seq = header[HDR_REQ_SEQ+:SEQ_W];

    check(flit[FLIT_W-1-:CRC_W] == crc_ref(flit, MESSAGE_W), $sformatf(
          "CRC %h, expected %h", flit[FLIT_W-1-:CRC_W], crc_ref(flit, MESSAGE_W)));
    check(header[7:5] == 3'b000, "header bits 7:5 not zero");
    if (HDR_USED < HDR_W) check(header >> HDR_USED == 0, "header bits above req_seq not zero");

    // Slot content against the reference model
    if (expect_slots.size() == 0) begin
      check(1'b0, "flit on the line with no slot decided");
      return;
    end
    want = expect_slots.pop_front();
    case (want.kind)
      K_INIT: begin
        check(kind == TYPE_INIT, $sformatf("type %0d, expected INIT", kind));
        check(
            seq == 0 && ack == {SEQ_W{1'b1}} && !header[HDR_REQ_VALID] && !header[HDR_REQ_KIND] &&
                  req_seq == 0,
            "INIT header fields");
      end
      K_NOP: begin
        check(kind == TYPE_NOP, $sformatf("type %0d, expected NOP", kind));
        check(seq == want.seq, $sformatf("NOP seq %0d, expected %0d", seq, want.seq));
      end
      default: begin
        check(kind == TYPE_PAYLOAD, $sformatf("type %0d, expected payload %0d", kind, want.seq));
        check(seq == want.seq, $sformatf("payload seq %0d, expected %0d", seq, want.seq));
        check((want.kind == K_NEW) == !sent_once[seq], $sformatf(
              "flit %0d first send %0b, expected %0b", seq, !sent_once[seq], want.kind == K_NEW));
      end
    endcase

    if (kind != TYPE_INIT) begin
      check(!header[HDR_INIT_SEEN], "init_seen set outside an INIT");
      if (header[HDR_REQ_VALID]) begin
        cov_req_sent++;
        if (taken.size() == 0) check(1'b0, "request in a header that was not taken");
        else begin
          req_t got = taken.pop_front();
          check(got.kind == header[HDR_REQ_KIND] && got.seq == req_seq, $sformatf(
                "request %0d/%0d, taken %0d/%0d", header[HDR_REQ_KIND], req_seq, got.kind, got.seq
                ));
        end
      end else check(!header[HDR_REQ_KIND] && req_seq == 0, "request fields without req_valid");
    end

    // Payload kept, header and CRC fields replaced, NOP and INIT bodies zero
    for (int b = 0; b < FLIT_BEATS; b++) begin
      logic [LINE_W-1:0] mask = {LINE_W{1'b1}};
      logic [LINE_W-1:0] want_beat = (kind == TYPE_PAYLOAD) ? flit_data[seq][b] : '0;
      if (b == 0) mask = mask & ~{{(LINE_W - HDR_W) {1'b0}}, {HDR_W{1'b1}}};
      if (b == FLIT_BEATS - 1) mask = mask & ~({{CRC_W{1'b1}}, {(LINE_W - CRC_W) {1'b0}}});
      if (((mon_beats[b] ^ want_beat) & mask) != 0) body_ok = 1'b0;
    end
    check(body_ok, $sformatf("flit body of type %0d seq %0d", kind, seq));

    if (kind == TYPE_PAYLOAD && !sent_once[seq]) begin
      int latency = mon_appear - last_in_cycle[seq];
      if (k_measure) begin
        lat_count++;
        if (latency < lat_min) lat_min = latency;
        if (latency > lat_max) lat_max = latency;
      end
      sent_once[seq] = 1'b1;
      if (seq == line_next) line_next = seq + 1'b1;
    end
  endtask

  // Reference model of one cycle: slot decision, then peer request, then timer
  task automatic model_cycle(input bit pick);
    logic [SEQ_W-1:0] sent = seq_dist(m_send, e_base);
    logic [SEQ_W-1:0] span = seq_dist(rxo_peer_ack, e_base) + 1'b1;
    bit ack_ok = rxo_peer_ack_valid && (span <= sent);
    logic [SEQ_W-1:0] released = ack_ok ? span : '0;
    logic [SEQ_W-1:0] oldest = e_base + released;
    bit gbn_before = m_gbn;
    logic [SEQ_W-1:0] start_before = m_gbn_start;
    bit expire = 1'b0;
    bit unacked = (m_send != e_base);
    int timeout_last = (cfg_replay_timeout == 0) ? 0 : cfg_replay_timeout - 1;
    int limit = (cfg_replay_limit == 0) ? 1 : cfg_replay_limit;

    check(sch_send_seq == m_send, $sformatf("sch_send_seq %0d, model %0d", sch_send_seq, m_send));
    check(sch_retrain == m_retrain, $sformatf("sch_retrain %0b, model %0b", sch_retrain, m_retrain
          ));

    // Slot decision
    if (pick) begin
      slot_t slot;
      bit done = 1'b0;
      if (!rxo_link_up) begin
        slot.kind = K_INIT;
        slot.seq  = '0;
        cov_init++;
        done = 1'b1;
      end
      if (!done) begin
        int best = -1;
        foreach (queue[q]) begin
          logic [SEQ_W-1:0] here = seq_dist(queue[q], e_base);
          if (here < sent && here >= released && (best < 0 || here < seq_dist(queue[best], e_base)))
            best = q;
        end
        if (best >= 0) begin
          slot.kind = K_REPLAY;
          slot.seq  = queue[best];
          queue.delete(best);
          done = 1'b1;
        end
      end
      if (!done && m_gbn) begin
        logic [SEQ_W-1:0] here = seq_dist(m_gbn_ptr, e_base);
        if (here < sent && here >= released) begin
          slot.seq = m_gbn_ptr;
          done = 1'b1;
        end else if (here != sent && released < sent) begin
          slot.seq = oldest;
          done = 1'b1;
          cov_gbn_skip++;
        end
        if (done) begin
          slot.kind = K_REPLAY;
          m_gbn_ptr = slot.seq + 1'b1;
          if (m_gbn_ptr == m_send) m_gbn = 1'b0;
        end else m_gbn = 1'b0;
      end
      // A flit whose last beat is taken in this cycle can be picked at once
      if (!done && (m_send != e_wr || e_take_last)) begin
        slot.kind = K_NEW;
        slot.seq = m_send;
        m_send = m_send + 1'b1;
        cov_new++;
        done = 1'b1;
      end
      if (!done) begin
        slot.kind = K_NOP;
        slot.seq  = m_send;
        cov_nop++;
      end
      if (slot.kind == K_REPLAY) cov_replay++;
      expect_slots.push_back(slot);
    end

    // Queued flits released by this cycle's ack leave the queue
    for (int q = queue.size() - 1; q >= 0; q--) begin
      logic [SEQ_W-1:0] here = seq_dist(queue[q], e_base);
      if (!(here < sent && here >= released)) begin
        queue.delete(q);
        cov_stale_skip++;
      end
    end

    // Peer request, after the ack of its header
    if (rxo_peer_req_valid) begin
      logic [SEQ_W-1:0] here = seq_dist(rxo_peer_req_seq, e_base);
      bit held = (here < sent) && (here >= released);
      if (!held) begin
        expect_count[E_DROP]++;
        cov_drop_window++;
      end else if (rxo_peer_req_kind == REQ_SELECTIVE) begin
        bit merged = 1'b0;
        foreach (queue[q]) if (queue[q] == rxo_peer_req_seq) merged = 1'b1;
        if (merged) cov_sel_merge++;
        else if (queue.size() == REQ_DEPTH) begin
          expect_count[E_DROP]++;
          cov_sel_full++;
        end else begin
          queue.push_back(rxo_peer_req_seq);
          cov_sel_push++;
        end
      end else if (gbn_before && start_before == rxo_peer_req_seq) cov_gbn_ignored++;
      else begin
        queue.delete();
        m_gbn = 1'b1;
        m_gbn_ptr = rxo_peer_req_seq;
        m_gbn_start = rxo_peer_req_seq;
        cov_gbn_start++;
      end
    end

    // Replay timer and retrain
    if (txb_ack_moved) begin
      m_timer = 0;
      m_run   = 0;
    end else if (unacked) begin
      if (m_timer >= timeout_last) begin
        expire  = 1'b1;
        m_timer = 0;
      end else m_timer++;
    end else m_timer = 0;

    if (expire) begin
      expect_count[E_EXPIRY]++;
      cov_expiry++;
      queue.delete();
      m_gbn = 1'b1;
      m_gbn_ptr = oldest;
      m_gbn_start = oldest;
      if (m_run < 255) m_run++;
    end
    if (expire && m_run >= limit) begin
      if (reg_retrain_clear && m_retrain) cov_set_over_clear++;
      if (!m_retrain) cov_retrain_set++;
      m_retrain = 1'b1;
    end else if (reg_retrain_clear) m_retrain = 1'b0;
  endtask

  // Event pulses within 4 cycles of their port cycle
  task automatic check_events();
    logic [E_COUNT-1:0] pulses = {
      sch_ev_expiry,
      sch_ev_req_drop,
      sch_ev_req_gbn,
      sch_ev_req_sel,
      sch_ev_replay,
      sch_ev_nop,
      sch_ev_payload
    };
    string names[E_COUNT] = '{
        "payload",
        "nop",
        "replay",
        "req_sel",
        "req_gbn",
        "req_drop",
        "expiry"
    };
    for (int e = 0; e < E_COUNT; e++) begin
      if (pulses[e]) seen_count[e]++;
      expect_hist[e][cyc%HIST] = expect_count[e];
      check(seen_count[e] <= expect_count[e], $sformatf("sch_ev_%s without its event", names[e]));
      if (cyc > 4)
        check(seen_count[e] >= expect_hist[e][(cyc-4)%HIST], $sformatf(
              "sch_ev_%s later than 4 cycles", names[e]));
    end
  endtask

  // Due requests from the receive half
  task automatic drive_requests();
    req_t head;
    if (sch_req_taken) begin
      check(rxo_req_valid, "sch_req_taken without rxo_req_valid");
      check(!req_stale, "sch_req_taken in the cycle after a take");
      if (rxo_req_valid && !req_stale) begin
        head.kind = rxo_req_kind;
        head.seq  = rxo_req_seq;
        taken.push_back(head);
        void'(pend.pop_front());
      end
    end

    if (rxo_req_valid && rxo_link_up && !sch_req_taken) req_wait++;
    else req_wait = 0;
    check(req_wait < 32 * FLIT_BEATS + 64, "due request never taken");

    // The cycle after a take still shows the old request
    req_stale = sch_req_taken;
    if (pend.size() < 3 && chance(k_req)) begin
      head.kind = rnd() % 2;
      head.seq  = rnd();
      pend.push_back(head);
    end
    if (!req_stale && pend.size() > 0 && chance(3)) begin
      pend[0].kind = rnd() % 2;
      pend[0].seq  = rnd();
    end
    if (chance(5)) req_show = !req_show;
    if (!req_stale) begin
      rxo_req_valid <= (pend.size() > 0) && req_show;
      rxo_req_kind  <= (pend.size() > 0) ? pend[0].kind : 1'b0;
      rxo_req_seq   <= (pend.size() > 0) ? pend[0].seq : '0;
    end
  endtask

  // Transmit buffer: intake, reads, acks
  task automatic drive_buffer();
    logic [SEQ_W-1:0] wr_next = e_wr;
    logic [SEQ_W-1:0] base_next = e_base;
    bit moved = 1'b0;
    logic [TX_ROW_W-1:0] rd_row = {sch_rd_seq[TX_W-1:0], sch_rd_beat};
    logic [TX_ROW_W-1:0] wr_row = {e_wr[TX_W-1:0], e_wr_beat};
    bit take = in_valid && e_ready;
    bit in_next;

    // Read of the row as it stands before this cycle's write
    txb_rd_data <= rd_stage;
    rd_stage <= sch_rd_valid ? mem[rd_row] : {LINE_W{1'bx}};

    if (sch_rd_valid && sch_hold_valid && seq_dist(sch_hold_seq, e_base) >= seq_dist(e_wr, e_base))
      cov_released_reading++;

    if (take) begin
      check(seq_dist(e_wr, e_base) < TX_FLITS, "protocol write into a held slot");
      check(!(sch_rd_valid && rd_row == wr_row), "protocol write into the row being read");
      check(!(sch_hold_valid && sch_hold_seq[TX_W-1:0] == e_wr[TX_W-1:0]),
            "protocol write into the held slot");
      mem[wr_row] = in_data;
      flit_data[e_wr][e_wr_beat] = in_data;
      if (e_wr_beat == FLIT_BEATS - 1) begin
        wr_next = e_wr + 1'b1;
        last_in_cycle[e_wr] = cyc;
        sent_once[e_wr] = 1'b0;
      end
      e_wr_beat = e_wr_beat + 1'b1;
    end

    if (rxo_peer_ack_valid) begin
      logic [SEQ_W-1:0] span = seq_dist(rxo_peer_ack, e_base) + 1'b1;
      if (span <= seq_dist(sch_send_seq, e_base) && span != 0) begin
        base_next = rxo_peer_ack + 1'b1;
        moved = 1'b1;
      end
    end

    // Ready as the buffer computes it, from the old base and the hold
    e_ready = (seq_dist(wr_next, e_base) != TX_FLITS) &&
        !(sch_hold_valid && sch_hold_seq[TX_W-1:0] == wr_next[TX_W-1:0]);
    e_wr = wr_next;
    e_base = base_next;
    txb_wr_seq <= wr_next;
    txb_base_seq <= base_next;
    txb_ack_moved <= moved;

    // Protocol side, with the last-beat strobe of the next cycle
    if (k_single) begin
      if (take && e_wr_beat == 0) single_gap = 3 + rnd() % (3 * FLIT_BEATS);
      else if (single_gap > 0 && e_wr_beat == 0) single_gap--;
      in_next = (e_wr_beat != 0) || (single_gap == 0 && wr_next == m_send && e_base == wr_next);
    end else in_next = chance(k_in);
    in_valid <= in_next;
    in_data  <= random_beat();
    e_take_last = in_next && e_ready && (e_wr_beat == BEAT_W'(FLIT_BEATS - 1));
    txb_take_last <= e_take_last;
  endtask

  // Peer acks and requests
  task automatic drive_peer();
    bit ack_valid = 1'b0;
    logic [SEQ_W-1:0] ack = e_base - 1'b1;
    int pick = rnd() % 10;
    logic [SEQ_W-1:0] outstanding = seq_dist(line_next, e_base);
    logic [SEQ_W-1:0] window = seq_dist(m_send, e_base);

    if (rxo_link_up && chance(k_ack)) begin
      ack_valid = 1'b1;
      if (k_ack_hold) ack = e_base - 1'b1;
      else if (pick == 0) ack = e_base - 2'd2 - (rnd() % TX_FLITS);
      else if (pick == 1) ack = m_send + (rnd() % 4);
      else if (outstanding > 0) ack = e_base + (rnd() % (outstanding + 1)) - 1'b1;
    end
    rxo_peer_ack_valid <= ack_valid;
    rxo_peer_ack <= ack;

    if (ack_valid && chance(k_peer_req)) begin
      logic kind = k_peer_sel_only ? REQ_SELECTIVE : (rnd() % 3 == 0);
      logic [SEQ_W-1:0] seq;
      pick = rnd() % 100;
      if (m_gbn && pick < k_gbn_repeat) begin
        kind = REQ_GO_BACK;
        seq  = m_gbn_start;
      end else if (pick < 85 && window > 0) seq = e_base + (rnd() % window);
      else if (pick < 92) seq = m_send + (rnd() % 3);
      else seq = e_base - 1'b1 - (rnd() % TX_FLITS);
      rxo_peer_req_valid <= 1'b1;
      rxo_peer_req_kind  <= kind;
      rxo_peer_req_seq   <= seq;
    end else begin
      rxo_peer_req_valid <= 1'b0;
      rxo_peer_req_kind  <= 1'b0;
      rxo_peer_req_seq   <= '0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_state();
      drive_reset();
    end else begin
      cyc++;
      ack_hist[cyc%HIST]  = rxo_ack;
      init_hist[cyc%HIST] = rxo_init_seen;

      monitor_line();
      model_cycle(u_dut.sch_pick);
      check_events();
      drive_requests();
      drive_buffer();
      drive_peer();

      line_tx_ready <= chance(k_ready);
      rxo_link_up   <= k_link_up;
      rxo_init_seen <= k_init_seen;
      if (chance(6)) rxo_ack <= rnd();
      reg_retrain_clear <= k_clear_high || chance(k_clear);
    end
  end

  // Phases
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    $display("tb_link_tx_sched: reset at cycle %0d", cyc);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic link_start();
    k_link_up   = 0;
    k_init_seen = 0;
    wait_cycles(5 * FLIT_BEATS + 7);
    k_init_seen = 1;
    wait_cycles(3 * FLIT_BEATS + 3);
    k_link_up = 1;
  endtask

  task automatic random_traffic(input int cycles);
    k_ready = 70;
    k_in = 60;
    k_ack = 100 / FLIT_BEATS;
    k_ack_hold = 0;
    k_peer_req = 40;
    k_gbn_repeat = 15;
    k_req = 20;
    k_clear = 1;
    wait_cycles(cycles);
  endtask

  // The flit records of this size against the reference CRC
  task automatic check_vectors();
    string path;
    string kind;
    string rest;
    int fd;
    int line_w;
    int flit_beats;
    int crc_w;
    bit ours = 1'b0;
    int lines = 0;
    logic [FLIT_W-1:0] message;
    logic [63:0] value;
    if (!$value$plusargs("vectors=%s", path)) begin
      check(1'b0, "no +vectors= file: the reference CRC cannot be checked");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%s", kind) == 1 && kind != "end") begin
      if (kind == "size") begin
        void'($fscanf(fd, "%d %d %d", line_w, flit_beats, crc_w));
        ours = line_w == LINE_W && flit_beats == FLIT_BEATS && crc_w == CRC_W;
      end else if (ours && kind == "flit") begin
        check($fscanf(fd, "%h %h", message, value) == 2, "short flit record");
        check(crc_ref(message, MESSAGE_W) == value[CRC_W-1:0], $sformatf(
              "reference CRC %h, crc package %h", crc_ref(message, MESSAGE_W), value[CRC_W-1:0]));
        lines++;
      end else begin
        void'($fgets(rest, fd));
      end
    end
    $fclose(fd);
    check(lines > 0, "no CRC vectors for this size");
  endtask

  function automatic void covered(input int count, input string what);
    check(count > 0, $sformatf("never exercised: %s", what));
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    cfg_replay_timeout = 16'd600;
    cfg_replay_limit   = 8'd8;
    check_vectors();

    // Link start with INITs
    do_reset(4);
    k_ready = 100;
    link_start();

    // Latency of single flits on a line without backpressure
    k_ack = 100 / FLIT_BEATS;
    k_single = 1;
    k_measure = 1;
    wait_cycles(FLIT_BEATS * 600);
    k_measure = 0;
    k_single  = 0;

    // Random traffic, backpressure, requests in and out of the window
    random_traffic(RANDOM_CYCLES / 2);

    // Full selective queue: flits go out unacknowledged, then the line
    // stalls while requests for them arrive
    k_ack = 0;
    k_peer_req = 0;
    k_in = 100;
    k_ready = 100;
    wait_cycles(40 * FLIT_BEATS);
    k_ready = 3;
    k_ack = 100;
    k_ack_hold = 1;
    k_peer_req = 100;
    k_peer_sel_only = 1;
    wait_cycles(60);
    k_peer_sel_only = 0;
    k_peer_req = 0;
    k_ready = 100;
    k_ack = 0;

    // Replay timer, limit and retrain, then a clear held over an expiry
    cfg_replay_timeout = 16'd25;
    cfg_replay_limit = 8'd3;
    k_in = 80;
    k_clear = 0;
    wait_cycles(400);
    check(m_retrain, "retrain not raised with no acks");
    k_clear_high = 1;
    cfg_replay_limit = 8'd0;
    cfg_replay_timeout = 16'd0;
    wait_cycles(30);
    cfg_replay_timeout = 16'd7;
    wait_cycles(60);
    k_clear_high = 0;
    k_clear = 0;
    wait_cycles(20);
    cfg_replay_timeout = 16'd40;
    cfg_replay_limit = 8'd8;
    k_ack = 100 / FLIT_BEATS;
    wait_cycles(200);
    k_clear_high = 1;
    wait_cycles(3);
    k_clear_high = 0;

    // Repeated go-back-N for the running replay's start
    k_peer_req = 60;
    k_gbn_repeat = 70;
    k_ack = 30;
    wait_cycles(3000);

    // Reset in the middle of traffic, then a second start
    random_traffic(RANDOM_CYCLES / 4);
    do_reset(3);
    link_start();
    random_traffic(RANDOM_CYCLES / 4);

    // Drain
    k_peer_req = 0;
    k_req = 0;
    k_in = 0;
    k_ready = 100;
    wait_cycles(40 * FLIT_BEATS);

    covered(cov_init, "INIT slot");
    covered(cov_nop, "NOP slot");
    covered(cov_new, "first send");
    covered(cov_replay, "replay");
    covered(cov_sel_push, "selective request queued");
    if (TX_FLITS > REQ_DEPTH) covered(cov_sel_full, "selective queue full");
    covered(cov_sel_merge, "selective request merged");
    covered(cov_gbn_start, "go-back-N started");
    covered(cov_gbn_ignored, "go-back-N for the running start ignored");
    covered(cov_drop_window, "request outside the window");
    covered(cov_stale_skip, "released queue entry removed");
    covered(cov_gbn_skip, "go-back-N skipped released flits");
    covered(cov_expiry, "timer expiry");
    covered(cov_retrain_set, "retrain raised");
    covered(cov_set_over_clear, "retrain set in the cycle of a clear");
    covered(cov_released_reading, "flit released while being read");
    covered(cov_req_sent, "request in a header");
    covered(cov_backpressure, "line backpressure");
    check(lat_count > 0, "no latency measured");
    check(lat_min <= 4, $sformatf("best latency %0d cycles, target 4", lat_min));
    check(lat_max <= 4 + FLIT_BEATS - 1, $sformatf(
          "worst latency %0d cycles, above 4 plus a NOP slot in progress", lat_max));
    check(taken.size() <= 2, $sformatf("%0d taken requests never sent", taken.size()));

    $display("tb_link_tx_sched: size %s, %0d cycles", SIZE_NAME, cyc);
    $display("tb_link_tx_sched: slots init %0d nop %0d new %0d replay %0d", cov_init, cov_nop,
             cov_new, cov_replay);
    $display(
        "tb_link_tx_sched: selective queued %0d full %0d, go-back-N %0d ignored %0d, drops %0d",
        cov_sel_push, cov_sel_full, cov_gbn_start, cov_gbn_ignored, cov_drop_window);
    $display("tb_link_tx_sched: expiries %0d, retrain raised %0d, set over clear %0d", cov_expiry,
             cov_retrain_set, cov_set_over_clear);
    $display(
        "tb_link_tx_sched: latency last protocol beat to first line beat: min %0d max %0d over %0d flits (target 4)",
        lat_min, lat_max, lat_count);
    $display("tb_link_tx_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link_tx_sched failed");
    $finish;
  end

endmodule
