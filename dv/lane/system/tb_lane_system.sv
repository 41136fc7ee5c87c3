// Codec over the lane block: encoder, lanes with dead lanes and bit errors,
// decoder

`timescale 1ns / 1ps

`include "acf_lane_tb_defs.svh"

module tb_lane_system;

  localparam int DATA_LANES = 32;
  localparam int SPARE_LANES = 2;
  localparam int AM_PERIOD = `LANE_AM_PERIOD;
  localparam int SKEW_WORDS = 4;
  localparam int FIFO_DEPTH = 16;
  localparam int PHYS_LANES = DATA_LANES + 1 + SPARE_LANES;
  localparam int LANE_W = 10;
  localparam int BEAT_W = DATA_LANES * LANE_W;
  localparam int PHY_W = PHYS_LANES * LANE_W;
  localparam int WORD_BEATS = 17;
  localparam int MESSAGE_SYMBOLS = 514;
  localparam int FRAMING_LABEL = DATA_LANES;
  localparam real PERIOD = 2.778;

  localparam bit [11:0] LANE_CTRL = 12'h008;
  localparam bit [11:0] LANE_STATUS = 12'h00C;
  localparam bit [11:0] LANE_CAUSE = 12'h010;
  localparam bit [11:0] LANE_REPAIR = 12'h018;
  localparam bit [11:0] CODEC_RX_ACTIVE = 12'h014;

  `include "acf_lane_system_harness.svh"

  assign phy_rst_n_b = rst_n;

  //--------------------------------------------------------------------
  // Clocks: B's clk a little off A's, lane B's phy_rx_clk is A's clk
  // delayed by less than half a period
  //--------------------------------------------------------------------
  real period_b = PERIOD;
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
  // Channel: per-lane skew, dead lanes and random bit errors
  //--------------------------------------------------------------------
  int skew[PHYS_LANES];
  int dead[PHYS_LANES];
  int error_per_million = 0;
  longint bits_flipped = 0;
  logic [69:0] history[PHYS_LANES];
  logic [PHY_W-1:0] channel_out;

  initial begin
    for (int p = 0; p < PHYS_LANES; p++) begin
      skew[p] = 0;
      dead[p] = 0;
      history[p] = '0;
    end
  end

  always @(posedge clk_a) begin
    for (int p = 0; p < PHYS_LANES; p++) begin
      logic [9:0] word;
      history[p] = {phy_tx_a[LANE_W*p+:LANE_W], history[p][69:10]};
      word = history[p][60-skew[p]+:10];
      if (dead[p] == 1) word = '0;
      else if (dead[p] == 2) word = 10'(next_random());
      else if (error_per_million > 0 && (next_random() % 100_000) < error_per_million / 10) begin
        word[range(0, 9)] ^= 1'b1;
        bits_flipped++;
      end
      channel_out[LANE_W*p+:LANE_W] = word;
    end
  end

  always @(negedge phy_clk_b) phy_rx_b <= channel_out;

  //--------------------------------------------------------------------
  // Encoder input, the queue to the lane's input, sent words
  //--------------------------------------------------------------------
  logic [BEAT_W-1:0] tx_queue[$];
  logic tx_queue_soc[$];
  logic [WORD_BEATS-1:0][BEAT_W-1:0] sent_words[$];
  logic [WORD_BEATS-1:0][BEAT_W-1:0] messages[$];
  logic [WORD_BEATS-1:0][BEAT_W-1:0] encoded;
  int encoded_beats = 0;
  longint words_sent = 0;
  longint words_encoded = 0;
  int max_queue = 0;

  // Encoder output, collected into words and queued for the lane
  always @(posedge clk_a) begin
    if (lane_tx_valid && lane_tx_ready) begin
      void'(tx_queue.pop_front());
      void'(tx_queue_soc.pop_front());
    end
    if (rst_n && enc_out_valid) begin
      check(!enc_out_cut, "encoder cut a word");
      if (enc_out_soc) encoded_beats = 0;
      if (encoded_beats < WORD_BEATS) encoded[encoded_beats] = enc_out_data;
      encoded_beats++;
      if (encoded_beats == WORD_BEATS) begin
        sent_words.push_back(encoded);
        words_encoded++;
      end
      tx_queue.push_back(enc_out_data);
      tx_queue_soc.push_back(enc_out_soc);
      if (tx_queue.size() > max_queue) max_queue = tx_queue.size();
    end
    lane_tx_valid <= tx_queue.size() > 0;
    lane_tx_data  <= (tx_queue.size() > 0) ? tx_queue[0] : '0;
    lane_tx_soc   <= (tx_queue.size() > 0) ? tx_queue_soc[0] : 1'b0;
  end

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int l = 0; l < DATA_LANES; l++) beat[LANE_W*l+:LANE_W] = 10'(next_random());
    return beat;
  endfunction

  // Words of RS(544,514), with gaps of one beat in about one beat in eight
  // so that the input stays below the rate the markers leave
  task automatic send_words(longint count);
    for (longint w = 0; w < count; w++) begin
      logic [WORD_BEATS-1:0][BEAT_W-1:0] message;
      for (int b = 0; b < WORD_BEATS; b++) begin
        message[b] = random_beat();
        for (int l = 0; l < DATA_LANES; l++)
        if (32 * b + l >= MESSAGE_SYMBOLS) message[b][LANE_W*l+:LANE_W] = '0;
      end
      messages.push_back(message);
      for (int b = 0; b < WORD_BEATS; b++) begin
        while (range(
            0, 7
        ) == 0) begin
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
  // Decoder output against the sent words
  //--------------------------------------------------------------------
  logic [WORD_BEATS-1:0][BEAT_W-1:0] received;
  int received_beats = 0;
  longint words_received = 0;
  longint words_corrected = 0;
  longint words_flagged = 0;
  longint words_clean = 0;
  longint symbols_corrected = 0;
  longint statuses = 0;
  longint poisoned_beats = 0;
  int erasures_seen[$];

  function automatic void compare_word();
    logic [WORD_BEATS-1:0][BEAT_W-1:0] expected;
    logic [WORD_BEATS-1:0][BEAT_W-1:0] message;
    int wrong;
    if (sent_words.size() == 0 || messages.size() == 0) begin
      check(0, $sformatf("decoder word %0d was never sent", words_received));
      return;
    end
    expected = sent_words[0];
    message  = messages[0];
    sent_words.delete(0);
    messages.delete(0);
    wrong = 0;
    for (int b = 0; b < WORD_BEATS; b++) begin
      if (received[b] !== expected[b]) wrong++;
      for (int l = 0; l < DATA_LANES; l++)
      if (32 * b + l < MESSAGE_SYMBOLS && expected[b][LANE_W*l+:LANE_W] !== message[b][LANE_W*l+:LANE_W])
        wrong++;
    end
    check(wrong == 0, $sformatf(
          "decoder word %0d differs from the sent word in %0d places", words_received, wrong));
  endfunction

  always @(posedge clk_b) begin
    if (rst_n && dec_out_valid) begin
      if (dec_out_soc) begin
        check(received_beats == 0 || received_beats == WORD_BEATS, $sformatf(
              "decoder word %0d has %0d beats", words_received, received_beats));
        received_beats = 0;
      end
      if (dec_out_poison) poisoned_beats++;
      if (received_beats < WORD_BEATS) received[received_beats] = dec_out_data;
      received_beats++;
      if (received_beats == WORD_BEATS) begin
        compare_word();
        words_received++;
      end
    end
    if (rst_n && sts_valid) begin
      statuses++;
      if (sts_uncorr || sts_cut) words_flagged++;
      else if (sts_symbols != 0) words_corrected++;
      else words_clean++;
      symbols_corrected += sts_symbols;
      erasures_seen.push_back(int'(sts_erasures));
    end
  end


  //--------------------------------------------------------------------
  // Test
  //--------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint words;
    int named[2], unnamed, unnamed_label, label;
    bit [31:0] value, repair;
    int per_million;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 600;
    if (!$value$plusargs("ERROR_PPM=%d", per_million)) per_million = 1000;
    rng_state = 32'h9E37_79B9 ^ seed;
    void'(next_random());
    period_b = PERIOD * (1.0 + real'(range(-200, 200)) * 1.0e-6);
    phase_b  = PERIOD * real'(range(5, 45)) / 100.0;
    for (int p = 0; p < PHYS_LANES; p++) skew[p] = range(0, 39);

    // Two dead lanes named in REPAIR, and a third past the spares that
    // carries a data label
    named[0] = range(0, PHYS_LANES - 1);
    do named[1] = range(0, PHYS_LANES - 1); while (named[1] == named[0]);
    do begin
      unnamed = range(0, PHYS_LANES - 1);
      label = 0;
      unnamed_label = -1;
      for (int p = 0; p < PHYS_LANES; p++) begin
        if (p == named[0] || p == named[1]) continue;
        if (p == unnamed) unnamed_label = label;
        label++;
      end
    end while (unnamed == named[0] || unnamed == named[1] || unnamed_label < 0 ||
               unnamed_label >= DATA_LANES);
    dead[named[0]] = 1;
    dead[named[1]] = 2;
    dead[unnamed] = 2;
    repair = {16'd0, 2'b10, 6'(named[1]), 2'b10, 6'(named[0])};
    $display(
        "tb_lane_system seed %0d AM_PERIOD %0d: dead lanes %0d and %0d named, %0d (data lane %0d) not; B clk %0.6f ns, phase %0.3f ns, %0d errors per million words",
        seed, AM_PERIOD, named[0], named[1], unnamed, unnamed_label, period_b, phase_b,
        per_million);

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
    #(0.1);
    rst_n = 0;
    repeat (8) @(negedge clk_a);
    rst_n = 1;

    // Codec at its reset code, RS(544,514)
    read_reg(3, CODEC_RX_ACTIVE, value);
    check(value == {4'd0, 4'd15, 4'd0, 4'd15, 6'd0, 10'd544}, $sformatf(
          "decoder active code 0x%08h is not RS(544,514)", value));

    // Repair in training on both ends, then the receiver restarts on the
    // new labels
    write_reg(1, LANE_REPAIR, repair);
    write_reg(2, LANE_REPAIR, repair);
    wait_tx_settled(1);
    wait_tx_settled(2);
    write_reg(2, LANE_CTRL, 32'h2);
    repeat (6 * AM_PERIOD) @(posedge clk_b);
    check(lane_rx_aligned === 1'b1, "lane B not aligned after the repair");
    write_reg(1, LANE_CTRL, 32'h1);
    wait_tx_settled(1);

    error_per_million = per_million;
    send_words(words);
    repeat (4 * AM_PERIOD + 400) @(posedge clk_b);
    error_per_million = 0;

    check(words_encoded == words_sent, $sformatf(
          "%0d words encoded of %0d sent", words_encoded, words_sent));
    check(words_received == words_sent, $sformatf(
          "%0d words decoded of %0d sent", words_received, words_sent));
    check(statuses == words_sent, $sformatf("%0d statuses for %0d words", statuses, words_sent));
    check(words_flagged == 0 && poisoned_beats == 0, $sformatf(
          "%0d words flagged, %0d beats poisoned", words_flagged, poisoned_beats));
    check(words_corrected > 0, "no word needed a correction");
    foreach (erasures_seen[i])
    check(erasures_seen[i] == WORD_BEATS, $sformatf(
          "word %0d arrived with %0d erasures, expected %0d", i, erasures_seen[i], WORD_BEATS));
    read_reg(2, LANE_CAUSE, value);
    check((value & 32'h1E) == 0, $sformatf("lane B CAUSE 0x%02h", value));
    $display(
        "measure lane_system: %0d words sent, %0d decoded, %0d corrected, %0d clean, %0d flagged",
        words_sent, words_received, words_corrected, words_clean, words_flagged);
    $display(
        "measure lane_system: %0d symbols corrected, %0d bits flipped in the channel, transmit queue peak %0d beats",
        symbols_corrected, bits_flipped, max_queue);
    $display("tb_lane_system: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("%0d errors", failed);
    $finish;
  end

endmodule
