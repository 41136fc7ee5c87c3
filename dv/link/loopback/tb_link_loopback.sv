// Two link ends through two codecs and a symbol-error channel each way

`timescale 1ns / 1ps

module tb_link_loopback;

  localparam real CLOCK_PERIOD = 2.778;

  // Link build (default size)
  localparam int LINE_W = 320;
  localparam int FLIT_BEATS = 8;
  localparam int SEQ_W = 10;
  localparam int FLIT_W = LINE_W * FLIT_BEATS;
  localparam int OUT_W = 2 * LINE_W;
  localparam int TRANSFERS = FLIT_BEATS / 2;
  localparam int SEQ_NUMS = 1 << SEQ_W;
  localparam int CRC_W = 64;
  localparam int HDR_W = 64;

  // Header fields
  localparam int HDR_REQ_VALID = 3;
  localparam int HDR_REQ_KIND = 4;
  localparam int HDR_SEQ = 8;
  localparam int HDR_ACK = HDR_SEQ + SEQ_W;
  localparam int HDR_REQ_SEQ = HDR_ACK + SEQ_W;
  localparam logic [1:0] TYPE_PAYLOAD = 2'd1;
  localparam logic [1:0] TYPE_NOP = 2'd2;
  localparam logic [1:0] TYPE_INIT = 2'd3;

  // Codec code RS(542,512), t = 15, limit 15, correct mode
  localparam int CODE_N = 542;
  localparam int CODE_T = 15;
  localparam logic [31:0] RX_CODE_VALUE = (32'(CODE_T) << 24) | (32'(CODE_T) << 16) | 32'(CODE_N);
  localparam logic [31:0] TX_CODE_VALUE = (32'(CODE_T) << 16) | 32'(CODE_N);

  // Codec registers
  localparam logic [11:0] CODEC_STATUS = 12'h00C;
  localparam logic [11:0] CODEC_RX_CODE = 12'h010;
  localparam logic [11:0] CODEC_RX_ACTIVE = 12'h014;
  localparam logic [11:0] CODEC_TX_CODE = 12'h018;
  localparam logic [11:0] CODEC_TX_ACTIVE = 12'h01C;

  // Link counters, in the order of their offsets from 0x040
  typedef enum int {
    TX_PAYLOAD,
    TX_NOPS,
    TX_REPLAYS,
    RX_DELIVERED,
    RX_BAD,
    RX_DUPS,
    REQ_SEL,
    REQ_GBN,
    REQ_DROPS,
    EXPIRIES,
    ACK_ERRS,
    STRAY_BEATS,
    RX_IGNORED,
    RX_DISCARDS,
    COUNTERS
  } counter_e;

  localparam int HISTORY = 64;
  localparam int INIT_HOLDOFF = 1024;

  logic                clk;
  logic                link_rst_n;
  logic                codec_rst_n;
  longint              cycle = 0;

  // Link ends
  logic                tx_in_valid   [2];
  logic                tx_in_ready   [2];
  logic   [LINE_W-1:0] tx_in_data    [2];
  logic                line_tx_valid [2];
  logic                line_tx_ready [2];
  logic                line_tx_sof   [2];
  logic   [LINE_W-1:0] line_tx_data  [2];
  logic                line_rx_valid [2];
  logic                line_rx_sof   [2];
  logic   [LINE_W-1:0] line_rx_data  [2];
  logic                line_rx_poison[2];
  logic                rx_out_valid  [2];
  logic                rx_out_sof    [2];
  logic   [ OUT_W-1:0] rx_out_data   [2];
  logic                link_up       [2];
  logic                retrain_req   [2];
  logic                stall         [2];

  // Codecs
  logic                enc_in_valid  [2];
  logic                enc_in_soc    [2];
  logic   [LINE_W-1:0] enc_in_data   [2];
  logic                enc_out_valid [2];
  logic                enc_out_soc   [2];
  logic   [LINE_W-1:0] enc_out_data  [2];
  logic                dec_in_valid  [2];
  logic                dec_in_soc    [2];
  logic   [LINE_W-1:0] dec_in_data   [2];
  logic                dec_out_valid [2];
  logic                dec_out_soc   [2];
  logic   [LINE_W-1:0] dec_out_data  [2];
  logic                dec_out_poison[2];
  logic                sts_valid     [2];
  logic                sts_uncorr    [2];

  // APB buses: 0 and 1 the link ends, 2 and 3 their codecs
  logic                psel          [4];
  logic                penable       [4];
  logic                pwrite        [4];
  logic   [      11:0] paddr         [4];
  logic   [      31:0] pwdata        [4];
  logic   [       3:0] pstrb         [4];
  logic   [      31:0] prdata        [4];
  logic                pready        [4];
  logic                pslverr       [4];

  // Scoreboard state
  typedef struct {
    logic [FLIT_W-1:0] data;
    longint            cycle;
  } flit_t;

  flit_t expected[2][$];
  int passed = 0;
  int failed = 0;

  // Traffic plan per end
  int offer_left[2] = '{0, 0};
  int gap_percent[2] = '{0, 0};
  int stall_percent = 0;
  int offered[2] = '{0, 0};
  int delivered[2] = '{0, 0};
  longint latency_bound = 20000;
  longint latency_max[2] = '{0, 0};
  real latency_sum[2] = '{0.0, 0.0};

  // Line monitors per end
  longint events[2][COUNTERS];
  longint history[2][COUNTERS][HISTORY];
  int next_new_seq[2] = '{0, 0};
  longint last_payload_tx_cycle[2] = '{0, 0};
  int ack_seen[2] = '{-1, -1};
  longint ack_seen_cycle[2] = '{0, 0};
  int codewords_uncorr[2] = '{0, 0};
  int codewords[2] = '{0, 0};
  int codec_misses[2] = '{0, 0};
  int miscorrections[2] = '{0, 0};
  bit retrain_seen[2] = '{0, 0};

  typedef struct {
    int     seq;
    longint cycle;
  } send_t;

  send_t rtt_pending[2][$];
  bit rtt_measure = 1'b0;
  longint rtt_min = 0;
  longint rtt_max = 0;
  real rtt_sum = 0.0;
  int rtt_samples = 0;

  // DUT ends and codecs
  for (genvar e = 0; e < 2; e++) begin : g_end
    acf_link link (
        .clk(clk),
        .rst_n(link_rst_n),
        .tx_in_valid(tx_in_valid[e]),
        .tx_in_ready(tx_in_ready[e]),
        .tx_in_data(tx_in_data[e]),
        .line_tx_valid(line_tx_valid[e]),
        .line_tx_ready(line_tx_ready[e]),
        .line_tx_sof(line_tx_sof[e]),
        .line_tx_data(line_tx_data[e]),
        .line_rx_valid(line_rx_valid[e]),
        .line_rx_sof(line_rx_sof[e]),
        .line_rx_data(line_rx_data[e]),
        .line_rx_poison(line_rx_poison[e]),
        .rx_out_valid(rx_out_valid[e]),
        .rx_out_sof(rx_out_sof[e]),
        .rx_out_data(rx_out_data[e]),
        .link_up(link_up[e]),
        .retrain_req(retrain_req[e]),
        .psel(psel[e]),
        .penable(penable[e]),
        .pwrite(pwrite[e]),
        .paddr(paddr[e]),
        .pwdata(pwdata[e]),
        .pstrb(pstrb[e]),
        .pprot(3'b000),
        .prdata(prdata[e]),
        .pready(pready[e]),
        .pslverr(pslverr[e])
    );

    acf_link_fec_adapter adapter (
        .clk(clk),
        .rst_n(link_rst_n),
        .stall(stall[e]),
        .line_tx_valid(line_tx_valid[e]),
        .line_tx_ready(line_tx_ready[e]),
        .line_tx_sof(line_tx_sof[e]),
        .line_tx_data(line_tx_data[e]),
        .line_rx_valid(line_rx_valid[e]),
        .line_rx_sof(line_rx_sof[e]),
        .line_rx_data(line_rx_data[e]),
        .line_rx_poison(line_rx_poison[e]),
        .enc_valid(enc_in_valid[e]),
        .enc_soc(enc_in_soc[e]),
        .enc_data(enc_in_data[e]),
        .dec_valid(dec_out_valid[e]),
        .dec_soc(dec_out_soc[e]),
        .dec_data(dec_out_data[e]),
        .dec_poison(dec_out_poison[e])
    );

    acf_top codec (
        .clk(clk),
        .rst_n(codec_rst_n),
        .rx_in_valid(dec_in_valid[e]),
        .rx_in_soc(dec_in_soc[e]),
        .rx_in_data(dec_in_data[e]),
        .rx_in_erase('0),
        .rx_out_valid(dec_out_valid[e]),
        .rx_out_soc(dec_out_soc[e]),
        .rx_out_data(dec_out_data[e]),
        .rx_out_poison(dec_out_poison[e]),
        .rx_sts_valid(sts_valid[e]),
        .rx_sts_uncorr(sts_uncorr[e]),
        .rx_sts_detect(),
        .rx_sts_cut(),
        .rx_sts_symbols(),
        .rx_sts_bits(),
        .rx_sts_erasures(),
        .tx_in_valid(enc_in_valid[e]),
        .tx_in_soc(enc_in_soc[e]),
        .tx_in_data(enc_in_data[e]),
        .tx_out_valid(enc_out_valid[e]),
        .tx_out_soc(enc_out_soc[e]),
        .tx_out_data(enc_out_data[e]),
        .tx_out_cut(),
        .psel(psel[2+e]),
        .penable(penable[2+e]),
        .pwrite(pwrite[2+e]),
        .paddr(paddr[2+e]),
        .pwdata(pwdata[2+e]),
        .pstrb(pstrb[2+e]),
        .pprot(3'b000),
        .prdata(prdata[2+e]),
        .pready(pready[2+e]),
        .pslverr(pslverr[2+e])
    );

    // Encoder of this end to the decoder of the other
    acf_link_fec_channel channel (
        .clk(clk),
        .rst_n(codec_rst_n),
        .in_valid(enc_out_valid[e]),
        .in_soc(enc_out_soc[e]),
        .in_data(enc_out_data[e]),
        .out_valid(dec_in_valid[1-e]),
        .out_soc(dec_in_soc[1-e]),
        .out_data(dec_in_data[1-e])
    );
  end

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [LINE_W-1:0] random_beat();
    logic [LINE_W-1:0] beat;
    for (int i = 0; i < LINE_W; i += 32) beat[i+:32] = $urandom;
    return beat;
  endfunction

  // The link owns the header and CRC fields, which arrive as zero
  function automatic logic [FLIT_W-1:0] payload_of(logic [FLIT_W-1:0] flit);
    flit[HDR_W-1:0] = '0;
    flit[FLIT_W-1-:CRC_W] = '0;
    return flit;
  endfunction

  function automatic bit seq_covers(int ack, int seq);
    return ((ack - seq) & (SEQ_NUMS - 1)) < SEQ_NUMS / 2;
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Protocol transmit traffic, one process per end
  for (genvar e = 0; e < 2; e++) begin : g_traffic
    logic [FLIT_W-1:0] flit;
    int beat;
    bit in_flit;

    always @(posedge clk) begin
      if (!link_rst_n) begin
        tx_in_valid[e] <= 1'b0;
        tx_in_data[e]  <= '0;
        beat = 0;
        in_flit = 1'b0;
      end else begin
        if (tx_in_valid[e] && tx_in_ready[e]) begin
          flit[beat*LINE_W+:LINE_W] = tx_in_data[e];
          beat++;
          if (beat == FLIT_BEATS) begin
            expected[1-e].push_back('{data: payload_of(flit), cycle: cycle});
            offered[e]++;
            beat = 0;
            in_flit = 1'b0;
          end
        end
        if (!(tx_in_valid[e] && !tx_in_ready[e])) begin
          bit go;
          go = $urandom_range(99) >= gap_percent[e];
          if (!in_flit && offer_left[e] > 0 && go) begin
            offer_left[e]--;
            in_flit = 1'b1;
          end else if (!in_flit) go = 1'b0;
          tx_in_valid[e] <= go;
          tx_in_data[e]  <= go ? random_beat() : '0;
        end
      end
    end

    always @(posedge clk) stall[e] <= $urandom_range(99) < stall_percent;
  end

  // Monitors per end: line transmit, line receive and protocol receive
  for (genvar e = 0; e < 2; e++) begin : g_monitor
    logic [FLIT_W-1:0] flit;
    int part;
    longint last_transfer;
    int rx_beat;
    bit rx_poison;

    always @(posedge clk) begin
      if (link_rst_n) begin

        // Line transmit headers
        if (line_tx_valid[e] && line_tx_ready[e] && line_tx_sof[e]) begin
          logic [HDR_W-1:0] header;
          int seq;
          header = line_tx_data[e][HDR_W-1:0];
          seq = int'(header[HDR_SEQ+:SEQ_W]);
          case (header[1:0])
            TYPE_PAYLOAD: begin
              last_payload_tx_cycle[e] = cycle;
              if (seq == next_new_seq[e]) begin
                events[e][TX_PAYLOAD]++;
                rtt_pending[e].push_back('{seq: seq, cycle: cycle});
                next_new_seq[e] = (seq + 1) % SEQ_NUMS;
              end else events[e][TX_REPLAYS]++;
            end
            TYPE_NOP, TYPE_INIT: events[e][TX_NOPS]++;
            default:
            check(1'b0, $sformatf("end %0d sent a flit of type 0, header %016h", e, header));
          endcase
          if (header[1:0] != TYPE_INIT && header[HDR_REQ_VALID])
            events[e][header[HDR_REQ_KIND]?REQ_GBN : REQ_SEL]++;
        end

        // Line receive: bad flits, and acks of good ones
        if (line_rx_valid[e]) begin
          if (line_rx_sof[e]) begin
            rx_beat   = 0;
            rx_poison = 1'b0;
          end
          rx_poison |= line_rx_poison[e];
          if (line_rx_sof[e] && !line_rx_poison[e] &&
              line_rx_data[e][1:0] inside {TYPE_PAYLOAD, TYPE_NOP}) begin
            int ack;
            ack = int'(line_rx_data[e][HDR_ACK+:SEQ_W]);
            if (ack != ack_seen[e]) begin
              ack_seen[e] = ack;
              ack_seen_cycle[e] = cycle;
            end
            while (rtt_pending[e].size() > 0 && seq_covers(
                ack, rtt_pending[e][0].seq
            )) begin
              longint rtt;
              rtt = cycle - rtt_pending[e][0].cycle;
              void'(rtt_pending[e].pop_front());
              if (rtt_measure) begin
                if (rtt_samples == 0 || rtt < rtt_min) rtt_min = rtt;
                if (rtt > rtt_max) rtt_max = rtt;
                rtt_sum += rtt;
                rtt_samples++;
              end
            end
          end
          rx_beat++;
          if (rx_beat == FLIT_BEATS && rx_poison) events[e][RX_BAD]++;
        end

        // Protocol receive
        if (part != 0 && (!rx_out_valid[e] || rx_out_sof[e])) begin
          check(1'b0, $sformatf("end %0d: flit delivery broken after %0d transfers", e, part));
          part = 0;
        end
        if (rx_out_valid[e]) begin
          if (!rx_out_sof[e] && part == 0) begin
            check(1'b0, $sformatf("end %0d: transfer without SOF outside a flit", e));
          end else begin
            if (rx_out_sof[e]) events[e][RX_DELIVERED]++;
            flit[part*OUT_W+:OUT_W] = rx_out_data[e];
            part++;
            if (part == TRANSFERS) begin
              part = 0;
              delivered[e]++;
              if (expected[e].size() == 0) begin
                check(1'b0, $sformatf("end %0d: flit delivered that was never sent", e));
              end else begin
                flit_t  sent;
                longint latency;
                sent = expected[e].pop_front();
                latency = cycle - (TRANSFERS - 1) - sent.cycle;
                check(flit === sent.data, $sformatf(
                      "end %0d: flit %0d differs from the one sent", e, delivered[e] - 1));
                check(latency <= latency_bound, $sformatf(
                      "end %0d: flit %0d took %0d cycles", e, delivered[e] - 1, latency));
                if (latency > latency_max[e]) latency_max[e] = latency;
                latency_sum[e] += latency;
              end
            end
          end
        end

        if (retrain_req[e]) retrain_seen[e] = 1'b1;
      end else begin
        part = 0;
        rx_beat = FLIT_BEATS;
        rtt_pending[e].delete();
        next_new_seq[e] = 0;
      end

      for (int i = 0; i < COUNTERS; i++) history[e][i][cycle%HISTORY] = events[e][i];
    end

    // Decoder status of the words coming into this end
    always @(posedge clk) begin
      if (codec_rst_n && sts_valid[e]) begin
        int errors;
        codewords[e]++;
        if (sts_uncorr[e]) codewords_uncorr[e]++;
        if (g_end[1-e].channel.word_errors.size() == 0) begin
          check(1'b0, $sformatf("end %0d: decoder status without a word", e));
        end else begin
          errors = g_end[1-e].channel.word_errors.pop_front();
          if (errors <= CODE_T && sts_uncorr[e]) codec_misses[e]++;
          if (errors > CODE_T && !sts_uncorr[e]) miscorrections[e]++;
        end
      end
    end
  end

  // APB access on bus 0 to 3; returns the first access cycle
  task automatic apb_access(input int bus, input bit write, input logic [11:0] address,
                            input logic [31:0] wdata, input logic [3:0] strobe,
                            output logic [31:0] rdata, output logic error,
                            output longint first_access);
    @(posedge clk);
    psel[bus]    <= 1'b1;
    penable[bus] <= 1'b0;
    pwrite[bus]  <= write;
    paddr[bus]   <= address;
    pwdata[bus]  <= wdata;
    pstrb[bus]   <= write ? strobe : 4'b0000;
    @(posedge clk);
    penable[bus] <= 1'b1;
    first_access = -1;
    do begin
      @(posedge clk);
      if (first_access < 0) first_access = cycle;
    end while (pready[bus] !== 1'b1);
    rdata = prdata[bus];
    error = pslverr[bus];
    psel[bus]    <= 1'b0;
    penable[bus] <= 1'b0;
    pwrite[bus]  <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
  endtask

  task automatic apb_write(input int bus, input logic [11:0] address, input logic [31:0] value);
    logic [31:0] rdata;
    logic error;
    longint first_access;
    apb_access(bus, 1'b1, address, value, 4'b1111, rdata, error, first_access);
    check(!error, $sformatf("APB %0d: write to 0x%03h returned an error", bus, address));
  endtask

  task automatic apb_read(input int bus, input logic [11:0] address, output logic [31:0] value,
                          output longint first_access);
    logic error;
    apb_access(bus, 1'b0, address, '0, 4'b0000, value, error, first_access);
    check(!error, $sformatf("APB %0d: read of 0x%03h returned an error", bus, address));
  endtask

  // Counter read, checked against the line monitors where they count it
  task automatic read_counter(input int e, input counter_e counter, output longint value);
    logic [31:0] low, high;
    longint first_access, unused, lower, upper;
    logic [11:0] offset;
    offset = 12'h040 + 12'(8 * int'(counter));
    apb_read(e, offset, low, first_access);
    apb_read(e, offset + 12'h004, high, unused);
    value = {high[15:0], low};
    if (counter inside {TX_PAYLOAD, TX_NOPS, TX_REPLAYS, RX_DELIVERED, RX_BAD, REQ_SEL, REQ_GBN}) begin
      lower = history[e][counter][(first_access-8)%HISTORY];
      upper = history[e][counter][first_access%HISTORY];
      check(value >= lower && value <= upper, $sformatf(
            "end %0d: %s reads %0d, counted %0d to %0d", e, counter.name(), value, lower, upper));
    end
  endtask

  task automatic wait_drained(input longint limit, input string phase);
    longint start;
    start = cycle;
    while ((expected[0].size() > 0 || expected[1].size() > 0 ||
            offer_left[0] > 0 || offer_left[1] > 0 ||
            tx_in_valid[0] || tx_in_valid[1]) && cycle - start < limit)
      @(posedge clk);
    check(expected[0].size() == 0 && expected[1].size() == 0, $sformatf(
          "%s: %0d and %0d flits not delivered after %0d cycles",
          phase,
          expected[1].size(),
          expected[0].size(),
          limit
          ));
  endtask

  // Both ends idle: every flit must be acknowledged and never sent again
  task automatic check_acknowledged(input string phase);
    longint quiet = 3000;
    repeat (quiet) @(posedge clk);
    for (int e = 0; e < 2; e++) begin
      int last;
      if (offered[e] == 0) continue;
      last = (offered[e] - 1) % SEQ_NUMS;
      check(ack_seen[e] == last, $sformatf(
            "%s: end %0d last flit %0d, peer acks %0d", phase, e, last, ack_seen[e]));
      check(last_payload_tx_cycle[e] <= ack_seen_cycle[e] + 64, $sformatf(
            "%s: end %0d sent a payload flit at cycle %0d, acked at %0d",
            phase,
            e,
            last_payload_tx_cycle[e],
            ack_seen_cycle[e]
            ));
    end
  endtask

  task automatic run_phase(input string phase, input int flits_a, input int flits_b, input int gap,
                           input longint limit);
    longint start;
    int before_a, before_b;
    start = cycle;
    before_a = delivered[1];
    before_b = delivered[0];
    gap_percent = '{gap, gap};
    offer_left = '{flits_a, flits_b};
    wait_drained(limit, phase);
    $display(
        "%s: %0d + %0d flits in %0d cycles, %.3f flits per slot each way", phase,
        delivered[1] - before_a, delivered[0] - before_b, cycle - start,
        real'(delivered[1] - before_a + delivered[0] - before_b) * FLIT_BEATS / (2.0 * real'(cycle - start)));
  endtask

  // Test
  initial begin
    int unsigned delay;
    int weight_low, weight_mid, weight_high, flits;
    logic [31:0] value;
    longint unused, counter_value, released, first_up;

    link_rst_n  = 1'b1;
    codec_rst_n = 1'b1;
    foreach (psel[b]) begin
      psel[b] = 1'b0;
      penable[b] = 1'b0;
      pwrite[b] = 1'b0;
      paddr[b] = '0;
      pwdata[b] = '0;
      pstrb[b] = '0;
    end
    foreach (events[e, i]) events[e][i] = 0;

    if (!$value$plusargs("delay=%d", delay)) delay = 8;
    if (!$value$plusargs("weight_low=%d", weight_low)) weight_low = 4;
    if (!$value$plusargs("weight_mid=%d", weight_mid)) weight_mid = 8;
    if (!$value$plusargs("weight_high=%d", weight_high)) weight_high = 2;
    if (!$value$plusargs("flits=%d", flits)) flits = 400;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("bound=%d", latency_bound)) latency_bound = 20000;

    // Channel error counts: 0 to 13, 14 to 18, 19 and 20
    g_end[0].channel.delay = delay;
    g_end[1].channel.delay = delay;
    for (int k = 0; k <= 20; k++) begin
      int weight;
      weight = k < 14 ? weight_low : k <= 18 ? weight_mid : weight_high;
      g_end[0].channel.weight[k] = weight;
      g_end[1].channel.weight[k] = weight;
    end

    // Reset, then codes in both codecs before the links start
    #(CLOCK_PERIOD / 4);
    link_rst_n  = 1'b0;
    codec_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    codec_rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int e = 0; e < 2; e++) begin
      apb_write(2 + e, CODEC_RX_CODE, RX_CODE_VALUE);
      apb_write(2 + e, CODEC_TX_CODE, TX_CODE_VALUE);
      apb_read(2 + e, CODEC_RX_CODE, value, unused);
      check(value == RX_CODE_VALUE, $sformatf("codec %0d RX_CODE reads %h", e, value));
      apb_read(2 + e, CODEC_TX_CODE, value, unused);
      check(value == TX_CODE_VALUE, $sformatf("codec %0d TX_CODE reads %h", e, value));
      apb_read(2 + e, CODEC_STATUS, value, unused);
      check(value[0] == 1'b0, $sformatf("codec %0d flags a code error", e));
    end
    @(posedge clk);
    link_rst_n <= 1'b1;
    released = cycle;

    // Link start, not before the receive hold-off has passed
    fork
      wait (link_up[0] === 1'b1 || link_up[1] === 1'b1);
      repeat (8000) @(posedge clk);
    join_any
    disable fork;
    first_up = cycle;
    fork
      wait (link_up[0] === 1'b1 && link_up[1] === 1'b1);
      repeat (4000) @(posedge clk);
    join_any
    disable fork;
    check(link_up[0] === 1'b1 && link_up[1] === 1'b1, "link did not come up");
    check(first_up - released >= INIT_HOLDOFF, $sformatf(
          "link up %0d cycles after reset, inside the %0d-cycle hold-off",
          first_up - released,
          INIT_HOLDOFF
          ));
    $display("link up at cycle %0d, %0d cycles after reset", cycle, first_up - released);

    // Clean line: round trip
    rtt_measure = 1'b1;
    run_phase("clean", 64, 64, 0, 20000);
    rtt_measure = 1'b0;
    check(rtt_samples > 0, "no round trip measured");

    // Codes in force
    for (int e = 0; e < 2; e++) begin
      apb_read(2 + e, CODEC_RX_ACTIVE, value, unused);
      check(value == RX_CODE_VALUE, $sformatf("codec %0d RX_ACTIVE reads %h", e, value));
      apb_read(2 + e, CODEC_TX_ACTIVE, value, unused);
      check(value == TX_CODE_VALUE, $sformatf("codec %0d TX_ACTIVE reads %h", e, value));
    end

    // Symbol errors around t
    g_end[0].channel.errors_on = 1'b1;
    g_end[1].channel.errors_on = 1'b1;
    run_phase("errors_saturated", flits, flits, 0, 200000);
    run_phase("errors_gaps", flits / 2, flits / 2, 40, 200000);

    // Traffic that stops after an odd number of flits
    run_phase("odd_a1", 1, 0, 0, 50000);
    check_acknowledged("odd_a1");
    run_phase("odd_b3", 0, 3, 0, 50000);
    check_acknowledged("odd_b3");
    run_phase("odd_both", 5, 7, 30, 50000);
    check_acknowledged("odd_both");

    // Counters against the monitors, errors still on
    for (int e = 0; e < 2; e++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        counter_e id;
        id = counter_e'(c);
        read_counter(e, id, counter_value);
        $display("end %0d %s %0d", e, id.name(), counter_value);
        if (id inside {ACK_ERRS, STRAY_BEATS})
          check(counter_value == 0, $sformatf("end %0d: %s is %0d", e, id.name(), counter_value));
        if (id == TX_PAYLOAD)
          check(counter_value == offered[e], $sformatf(
                "end %0d: %0d flits offered, TX_PAYLOAD %0d", e, offered[e], counter_value));
        if (id == RX_DELIVERED)
          check(counter_value == delivered[e], $sformatf(
                "end %0d: %0d flits delivered, RX_DELIVERED %0d", e, delivered[e], counter_value));
      end
    end

    // Codec status against the channel
    for (int e = 0; e < 2; e++) begin
      check(codec_misses[e] == 0, $sformatf(
            "end %0d: %0d words within t came out uncorrectable", e, codec_misses[e]));
      check(g_end[0].adapter.framing_errors + g_end[1].adapter.framing_errors == 0,
            "adapter framing errors");
    end

    // Figures
    $display(
        "round trip (clean line, first send to covering ack): min %0d mean %.1f max %0d cycles, %0d samples",
        rtt_min, rtt_sum / rtt_samples, rtt_max, rtt_samples);
    for (int e = 0; e < 2; e++) begin
      $display("to end %0d: %0d flits, delivery latency mean %.1f max %0d cycles", e, delivered[e],
               latency_sum[e] / (delivered[e] > 0 ? delivered[e] : 1), latency_max[e]);
      $display(
          "to end %0d: %0d codewords, %0d uncorrectable (%.2f%%), %0d beyond t sent, %0d miscorrected, retrain %0b",
          e, codewords[e], codewords_uncorr[e],
          100.0 * codewords_uncorr[e] / (codewords[e] > 0 ? codewords[e] : 1),
          e == 0 ? g_end[1].channel.words_beyond_t : g_end[0].channel.words_beyond_t,
          miscorrections[e], retrain_seen[e]);
    end

    $display("tb_link_loopback: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2000000;
    wait (cycle > limit);
    $error("watchdog: still running after %0d cycles", limit);
    $display("tb_link_loopback: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
