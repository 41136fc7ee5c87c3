// Codec at RS(64,62) over the lane block, with breaks of delivery on the
// receive side

`timescale 1ns / 1ps

`include "acf_lane_tb_defs.svh"

module tb_lane_system_breaks;

  localparam int DATA_LANES = 32;
  localparam int SPARE_LANES = 2;
  localparam int AM_PERIOD = `LANE_AM_PERIOD;
  localparam int SKEW_WORDS = 4;
  localparam int FIFO_DEPTH = 16;
  localparam int PHYS_LANES = DATA_LANES + 1 + SPARE_LANES;
  localparam int LANE_W = 10;
  localparam int BEAT_W = DATA_LANES * LANE_W;
  localparam int PHY_W = PHYS_LANES * LANE_W;
  localparam int CODE_N = 64;
  localparam int CODE_T = 1;
  localparam int CODE_LIMIT = 1;
  localparam int WORD_BEATS = (CODE_N + DATA_LANES - 1) / DATA_LANES;
  localparam int MESSAGE_SYMBOLS = CODE_N - 2 * CODE_T;
  localparam int FRAMING_LANE = DATA_LANES;
  localparam real PERIOD = 2.778;

  localparam bit [9:0] SYNC_LOW = 10'h389;
  localparam bit [9:0] SYMBOL_DATA_SOC = 10'h28C;

  localparam bit [11:0] LANE_CTRL = 12'h008;
  localparam bit [11:0] LANE_STATUS = 12'h00C;
  localparam bit [11:0] LANE_CAUSE = 12'h010;
  localparam bit [11:0] LANE_THRESH = 12'h01C;
  localparam bit [11:0] LANE_OVERFLOWS = 12'h060;
  localparam bit [11:0] CODEC_STATUS = 12'h00C;
  localparam bit [11:0] CODEC_RX_CODE = 12'h010;
  localparam bit [11:0] CODEC_RX_ACTIVE = 12'h014;
  localparam bit [11:0] CODEC_TX_CODE = 12'h018;
  localparam bit [11:0] CODEC_TX_ACTIVE = 12'h01C;
  localparam bit [31:0] RX_CODE = {4'd0, 4'(CODE_LIMIT), 4'd0, 4'(CODE_T), 6'd0, 10'(CODE_N)};
  localparam bit [31:0] TX_CODE = {12'd0, 4'(CODE_T), 6'd0, 10'(CODE_N)};

  typedef logic [WORD_BEATS-1:0][BEAT_W-1:0] word_t;

  `include "acf_lane_system_harness.svh"

  //--------------------------------------------------------------------
  // Clocks: B's clk near A's, lane B's phy_rx_clk is A's clk delayed by
  // less than half a period
  //--------------------------------------------------------------------
  real period_b = PERIOD;
  real period_b_nominal = PERIOD;
  real phase_b = 0.5;

  initial begin
    clk_a = 0;
    forever #(PERIOD / 2.0) clk_a = ~clk_a;
  end

  initial begin
    clk_b = 0;
    #(0.3);
    forever #(period_b / 2.0) clk_b = ~clk_b;
  end

  always @(clk_a) phy_clk_b <= #(phase_b) clk_a;

  //--------------------------------------------------------------------
  // Channel: per-lane skew, and on the framing lane spoiled markers or
  // noise
  //--------------------------------------------------------------------
  int skew[PHYS_LANES];
  logic [69:0] history[PHYS_LANES];
  logic [PHY_W-1:0] channel_out;
  logic [9:0] framing_previous = '0;

  int loss_markers = 2;
  bit loss_busy = 0;
  bit loss_unlocked = 0;
  int loss_bad_in_row = 0;
  int loss_extra = 0;
  bit noise_armed = 0;
  int noise_length = 0;
  int noise_left = 0;
  longint markers_spoiled = 0;
  longint noise_words = 0;

  initial begin
    for (int p = 0; p < PHYS_LANES; p++) begin
      skew[p] = 0;
      history[p] = '0;
    end
  end

  // The marker that unlocks the framing lane is spoiled only when the beat
  // before it is a DATA_SOC, so that the loss falls between the two beats
  // of a word. Otherwise it passes clean and the count starts again.
  always @(posedge clk_a) begin
    for (int p = 0; p < PHYS_LANES; p++) begin
      logic [9:0] word;
      word = phy_tx_a[LANE_W*p+:LANE_W];
      if (p == FRAMING_LANE) begin
        if (loss_busy && word == SYNC_LOW) begin
          if (loss_unlocked) begin
            if (loss_extra > 0) begin
              word ^= '1;
              markers_spoiled++;
              loss_extra--;
            end else loss_busy = 0;
          end else if (loss_bad_in_row + 1 < loss_markers) begin
            word ^= '1;
            markers_spoiled++;
            loss_bad_in_row++;
          end else if (framing_previous == SYMBOL_DATA_SOC) begin
            word ^= '1;
            markers_spoiled++;
            loss_unlocked = 1;
          end else loss_bad_in_row = 0;
        end

        if (noise_left > 0) begin
          word = 10'(next_random());
          noise_words++;
          noise_left--;
        end else if (noise_armed && word == SYMBOL_DATA_SOC) begin
          noise_armed = 0;
          noise_left  = noise_length;
        end
        framing_previous = phy_tx_a[LANE_W*p+:LANE_W];
      end
      history[p] = {word, history[p][69:10]};
      channel_out[LANE_W*p+:LANE_W] = history[p][60-skew[p]+:10];
    end
  end

  always @(negedge phy_clk_b) phy_rx_b <= channel_out;

  //--------------------------------------------------------------------
  // Encoder input, the queue to the lane's input, sent words
  //--------------------------------------------------------------------
  logic [BEAT_W-1:0] tx_queue[$];
  logic tx_queue_soc[$];
  word_t messages[$];
  word_t encoded;
  longint sent_index[word_t];
  int encoded_beats = 0;
  int error_beat = -1;
  int error_lane = 0;
  logic [9:0] error_flip = '0;
  longint words_sent = 0;
  longint words_encoded = 0;
  longint symbols_changed = 0;
  bit stop_traffic = 0;
  bit inject_errors = 1;

  function automatic void record_sent(word_t word);
    word_t message;
    int wrong;
    if (messages.size() == 0) begin
      check(0, "encoder word without a message");
      return;
    end
    message = messages.pop_front();
    wrong   = 0;
    for (int p = 0; p < MESSAGE_SYMBOLS; p++)
    if (word[p/DATA_LANES][LANE_W*(p%DATA_LANES)+:LANE_W] !== message[p/DATA_LANES][LANE_W*(p%DATA_LANES)+:LANE_W])
      wrong++;
    check(wrong == 0, $sformatf("encoder word %0d changed %0d message symbols", words_encoded, wrong
          ));
    sent_index[word] = words_encoded;
    words_encoded++;
  endfunction

  // One word in six gets one symbol changed on its way to the lane, but
  // only while no break is near. Lanes that are still being placed after a
  // break erase their symbols, and one error on top of two erasures is
  // beyond RS(64,62) with limit 1, so the decoder may then fill the word
  // into another codeword.
  always @(posedge clk_a) begin
    if (lane_tx_valid && lane_tx_ready) begin
      void'(tx_queue.pop_front());
      void'(tx_queue_soc.pop_front());
    end
    if (rst_n && enc_out_valid) begin
      logic [BEAT_W-1:0] beat;
      check(!enc_out_cut, "encoder cut a word");
      if (enc_out_soc) begin
        encoded_beats = 0;
        error_beat = (inject_errors && range(0, 5) == 0) ? range(0, WORD_BEATS - 1) : -1;
        error_lane = range(0, DATA_LANES - 1);
        error_flip = 10'(range(1, 1023));
      end
      beat = enc_out_data;
      if (encoded_beats < WORD_BEATS) encoded[encoded_beats] = enc_out_data;
      if (encoded_beats == error_beat) begin
        beat[LANE_W*error_lane+:LANE_W] ^= error_flip;
        symbols_changed++;
      end
      encoded_beats++;
      if (encoded_beats == WORD_BEATS) record_sent(encoded);
      tx_queue.push_back(beat);
      tx_queue_soc.push_back(enc_out_soc);
    end
    lane_tx_valid <= tx_queue.size() > 0;
    lane_tx_data  <= (tx_queue.size() > 0) ? tx_queue[0] : '0;
    lane_tx_soc   <= (tx_queue.size() > 0) ? tx_queue_soc[0] : 1'b0;
  end

  // Mostly back to back, with an idle cycle before some words and inside
  // others, about 0.9 beats per cycle against the 60 of 64 the markers leave
  task automatic send_traffic();
    while (!stop_traffic) begin
      word_t message;
      int mix;
      for (int b = 0; b < WORD_BEATS; b++)
      for (int l = 0; l < DATA_LANES; l++)
      message[b][LANE_W*l+:LANE_W] = (DATA_LANES * b + l < MESSAGE_SYMBOLS) ? 10'(next_random()) : '0;
      messages.push_back(message);
      mix = range(0, 15);
      if (mix == 13 || mix == 14) begin
        @(negedge clk_a);
        enc_in_valid = 0;
      end
      for (int b = 0; b < WORD_BEATS; b++) begin
        if (b > 0 && mix == 15)
          repeat (range(
              1, 2
          )) begin
            @(negedge clk_a);
            enc_in_valid = 0;
          end
        @(negedge clk_a);
        enc_in_valid = 1;
        enc_in_soc   = (b == 0);
        enc_in_data  = message[b];
      end
      words_sent++;
    end
    @(negedge clk_a);
    enc_in_valid = 0;
  endtask

  //--------------------------------------------------------------------
  // Decoder output against the sent words, matched by content in order
  //--------------------------------------------------------------------
  word_t out_data[$];
  int out_beats[$];
  bit out_poison_all[$];
  bit out_poison_any[$];
  longint next_index = 0;
  longint tail_first = -1;
  longint tail_good = 0;
  longint words_out = 0;
  longint words_good = 0;
  longint words_clean = 0;
  longint words_corrected = 0;
  longint words_flagged = 0;
  longint words_cut = 0;
  longint words_wrong = 0;
  longint words_skipped = 0;

  function automatic void judge_word(word_t data, int beats, bit poison_all, bit poison_any,
                                     bit uncorrectable, bit cut, int symbols);
    longint index;
    words_out++;
    if (uncorrectable || cut) begin
      words_flagged++;
      if (cut) words_cut++;
      check(poison_all, $sformatf("flagged word %0d left with a beat not poisoned", words_out - 1));
      return;
    end

    check(beats == WORD_BEATS && !poison_any, $sformatf(
          "good word %0d has %0d beats, poison %0b", words_out - 1, beats, poison_any));
    if (!sent_index.exists(data)) begin
      words_wrong++;
      check(0, $sformatf(
            "word %0d marked good (%0d symbols corrected) equals no word sent: %h",
            words_out - 1,
            symbols,
            data
            ));
      return;
    end
    index = sent_index[data];
    check(index >= next_index, $sformatf(
          "word %0d marked good is sent word %0d, but sent word %0d has already come out",
          words_out - 1,
          index,
          next_index - 1
          ));
    if (index < next_index) return;
    words_skipped += index - next_index;
    next_index = index + 1;
    words_good++;
    if (symbols != 0) words_corrected++;
    else words_clean++;
    if (tail_first >= 0 && index >= tail_first) tail_good++;
  endfunction

  always @(posedge clk_b) begin
    if (rst_n && dec_out_valid) begin
      int last;
      if (dec_out_soc || out_beats.size() == 0) begin
        check(dec_out_soc, "decoder beat outside a word");
        out_data.push_back('0);
        out_beats.push_back(0);
        out_poison_all.push_back(1);
        out_poison_any.push_back(0);
      end
      last = out_beats.size() - 1;
      if (out_beats[last] < WORD_BEATS) out_data[last][out_beats[last]] = dec_out_data;
      out_beats[last]++;
      if (dec_out_poison) out_poison_any[last] = 1;
      else out_poison_all[last] = 0;
    end
    if (rst_n && sts_valid) begin
      if (out_beats.size() == 0) check(0, "decoder status without a word");
      else
        judge_word(out_data.pop_front(), out_beats.pop_front(), out_poison_all.pop_front(),
                   out_poison_any.pop_front(), sts_uncorr, sts_cut, int'(sts_symbols));
    end
  end


  task automatic wait_aligned(string dropped_after);
    int cycles;
    cycles = 0;
    while (lane_rx_aligned !== 1'b1 && cycles < 16 * AM_PERIOD) begin
      @(posedge clk_b);
      cycles++;
    end
    check(lane_rx_aligned === 1'b1, $sformatf("lane B not aligned %s", dropped_after));
  endtask

  //--------------------------------------------------------------------
  // Breaks
  //--------------------------------------------------------------------
  int receive_resets = 0;
  int framing_losses = 0;
  int framing_noises = 0;
  int overflow_stretches = 0;
  int stretches_dropping = 0;
  longint beats_dropped = 0;

  // Reset just after beat 0 of a word has left lane B, so beat 1 is still
  // in the FIFO or on its way
  task automatic receive_reset_break();
    do @(posedge clk_b); while (!(lane_rx_valid === 1'b1 && lane_rx_soc === 1'b1));
    #(PERIOD * real'(range(5, 60)) / 100.0);
    phy_rst_n_b = 0;
    repeat (range(1, 40)) @(posedge phy_clk_b);
    @(negedge phy_clk_b);
    phy_rst_n_b = 1;
    receive_resets++;
  endtask

  task automatic framing_loss_break();
    @(negedge clk_a);
    loss_extra = range(0, 3);
    loss_bad_in_row = 0;
    loss_unlocked = 0;
    loss_busy = 1;
    while (loss_busy) @(negedge clk_a);
    framing_losses++;
  endtask

  task automatic framing_noise_break();
    @(negedge clk_a);
    noise_length = range(4, 4 * AM_PERIOD);
    noise_armed  = 1;
    while (noise_armed || noise_left > 0) @(negedge clk_a);
    framing_noises++;
  endtask

  // The decoder side runs 20 to 35 percent slow, far outside the 1,000 ppm
  // the FIFO is sized for
  task automatic overflow_break();
    bit [31:0] dropped_before, dropped_after;
    read_reg(2, LANE_OVERFLOWS, dropped_before);
    period_b = period_b_nominal * real'(range(120, 135)) / 100.0;
    repeat (range(3, 6) * AM_PERIOD) @(posedge clk_b);
    period_b = period_b_nominal;
    read_reg(2, LANE_OVERFLOWS, dropped_after);
    overflow_stretches++;
    beats_dropped += dropped_after - dropped_before;
    if (dropped_after > dropped_before) stretches_dropping++;
    check(dropped_after > dropped_before, $sformatf(
          "overflow stretch %0d dropped no beat", overflow_stretches));
  endtask

  //--------------------------------------------------------------------
  // Test
  //--------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int breaks;
    longint good_before;
    bit [31:0] value;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("BREAKS=%d", breaks)) breaks = 48;
    rng_state = 32'h9E37_79B9 ^ seed;
    void'(next_random());
    period_b_nominal = PERIOD * (1.0 + real'(range(-200, 200)) * 1.0e-6);
    period_b = period_b_nominal;
    phase_b = PERIOD * real'(range(5, 45)) / 100.0;
    for (int p = 0; p < PHYS_LANES; p++) skew[p] = range(0, 39);
    $display(
        "tb_lane_system_breaks seed %0d AM_PERIOD %0d: RS(%0d,%0d) limit %0d, %0d breaks, B clk %0.6f ns, phase %0.3f ns",
        seed, AM_PERIOD, CODE_N, MESSAGE_SYMBOLS, CODE_LIMIT, breaks, period_b_nominal, phase_b);

    foreach (psel[b]) begin
      psel[b] = 0;
      penable[b] = 0;
      pwrite[b] = 0;
      paddr[b] = '0;
      pwdata[b] = '0;
      pstrb[b] = '0;
    end
    enc_in_valid = 0;
    enc_in_soc = 0;
    enc_in_data = '0;
    lane_tx_valid = 0;
    lane_tx_soc = 0;
    lane_tx_data = '0;
    phy_rx_b = '0;
    phy_rst_n_b = 1;
    #(0.1);
    rst_n = 0;
    repeat (8) @(negedge clk_a);
    rst_n = 1;

    // Both codecs at RS(64,62)
    write_reg(0, CODEC_TX_CODE, TX_CODE);
    write_reg(3, CODEC_RX_CODE, RX_CODE);
    read_reg(0, CODEC_TX_CODE, value);
    check(value == TX_CODE, $sformatf("encoder code 0x%08h, written 0x%08h", value, TX_CODE));
    read_reg(3, CODEC_RX_CODE, value);
    check(value == RX_CODE, $sformatf("decoder code 0x%08h, written 0x%08h", value, RX_CODE));
    read_reg(2, LANE_THRESH, value);
    loss_markers = (value[10:8] == 0) ? 1 : int'(value[10:8]);

    // Link up
    wait_aligned("after reset");
    write_reg(1, LANE_CTRL, 32'h1);
    wait_tx_settled(1);

    fork
      send_traffic();
      begin
        good_before = 0;
        for (int i = 0; i < breaks; i++) begin
          repeat (range(4, 7) * AM_PERIOD) @(posedge clk_b);
          wait_aligned($sformatf("before break %0d", i));
          repeat (2 * AM_PERIOD) @(posedge clk_b);
          check(words_good > good_before, $sformatf("no good word came out before break %0d", i));
          good_before = words_good;
          if (inject_errors) begin
            inject_errors = 0;
            repeat (2 * AM_PERIOD) @(posedge clk_b);
          end
          case (range(
              0, 3
          ))
            0: receive_reset_break();
            1: framing_loss_break();
            2: framing_noise_break();
            default: overflow_break();
          endcase
        end

        // Quiet tail, in which every word must come out good
        repeat (6 * AM_PERIOD) @(posedge clk_b);
        wait_aligned("after the last break");
        repeat (2 * AM_PERIOD) @(posedge clk_b);
        tail_first = words_encoded;
        inject_errors = 1;
        repeat (10 * AM_PERIOD) @(posedge clk_b);
        stop_traffic = 1;
      end
    join
    repeat (4 * AM_PERIOD + 400) @(posedge clk_b);

    check(words_encoded == words_sent, $sformatf(
          "%0d words encoded of %0d sent", words_encoded, words_sent));
    check(out_beats.size() == 0, $sformatf("%0d decoder words without status", out_beats.size()));
    check(words_encoded - tail_first > 0 && tail_good == words_encoded - tail_first, $sformatf(
          "%0d of the %0d words sent after the last break came out good",
          tail_good,
          words_encoded - tail_first
          ));
    check(words_good > words_encoded / 2, $sformatf(
          "only %0d of %0d words came out good", words_good, words_encoded));
    check(words_corrected > 0, "no word needed a correction");
    check(breaks == 0 || words_flagged > 0, "no break cut or spoiled a word");
    read_reg(3, CODEC_RX_ACTIVE, value);
    check(value == RX_CODE, $sformatf("decoder active code 0x%08h", value));
    read_reg(0, CODEC_TX_ACTIVE, value);
    check(value == TX_CODE, $sformatf("encoder active code 0x%08h", value));
    read_reg(3, CODEC_STATUS, value);
    check(value[0] == 1'b0, "decoder CFG_ERR set");

    $display(
        "measure lane_system_breaks: %0d words sent, %0d words out, %0d good and equal (%0d clean, %0d corrected), %0d flagged or cut (%0d cut), %0d good but wrong",
        words_encoded, words_out, words_good, words_clean, words_corrected, words_flagged,
        words_cut, words_wrong);
    $display(
        "measure lane_system_breaks: breaks: %0d receive resets, %0d framing losses, %0d framing noise, %0d overflow stretches (%0d dropping, %0d beats dropped)",
        receive_resets, framing_losses, framing_noises, overflow_stretches, stretches_dropping,
        beats_dropped);
    $display(
        "measure lane_system_breaks: %0d sent words never out good, %0d symbols changed before the line, %0d markers spoiled, %0d noise words, tail %0d of %0d words good",
        words_skipped + (words_encoded - next_index), symbols_changed, markers_spoiled,
        noise_words, tail_good, words_encoded - tail_first);
    $display("tb_lane_system_breaks: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("%0d errors", failed);
    $finish;
  end

endmodule
