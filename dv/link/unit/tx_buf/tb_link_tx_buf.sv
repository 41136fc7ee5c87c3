// Unit testbench of the link transmit buffer against a cycle model
module tb_link_tx_buf;

`ifdef TB_SMALL
  localparam integer LINE_W = 32;
  localparam integer FLIT_BEATS = 2;
  localparam integer SEQ_W = 4;
  localparam integer TX_FLITS = 4;
  localparam integer RX_FLITS = 4;
  localparam integer CRC_W = 8;
  localparam [63:0] CRC_POLY = 64'h07;
`else
  localparam integer LINE_W = 320;
  localparam integer FLIT_BEATS = 8;
  localparam integer SEQ_W = 10;
  localparam integer TX_FLITS = 128;
  localparam integer RX_FLITS = 64;
  localparam integer CRC_W = 64;
  localparam [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
`endif

  `include "acf_link_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tx_in_valid;
  logic tx_in_ready;
  logic [LINE_W-1:0] tx_in_data;
  logic rxo_peer_ack_valid;
  logic [SEQ_W-1:0] rxo_peer_ack;
  logic [SEQ_W-1:0] sch_send_seq;
  logic sch_hold_valid;
  logic [SEQ_W-1:0] sch_hold_seq;
  logic sch_rd_valid;
  logic [SEQ_W-1:0] sch_rd_seq;
  logic [BEAT_W-1:0] sch_rd_beat;
  logic [LINE_W-1:0] txb_rd_data;
  logic [SEQ_W-1:0] txb_wr_seq;
  logic txb_take_last;
  logic [SEQ_W-1:0] txb_base_seq;
  logic txb_ack_moved;
  logic txb_ev_ack_err;

  always #5 clk = ~clk;

  acf_link_tx_buf #(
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
      .tx_in_valid(tx_in_valid),
      .tx_in_ready(tx_in_ready),
      .tx_in_data(tx_in_data),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .sch_send_seq(sch_send_seq),
      .sch_hold_valid(sch_hold_valid),
      .sch_hold_seq(sch_hold_seq),
      .sch_rd_valid(sch_rd_valid),
      .sch_rd_seq(sch_rd_seq),
      .sch_rd_beat(sch_rd_beat),
      .txb_rd_data(txb_rd_data),
      .txb_wr_seq(txb_wr_seq),
      .txb_take_last(txb_take_last),
      .txb_base_seq(txb_base_seq),
      .txb_ack_moved(txb_ack_moved),
      .txb_ev_ack_err(txb_ev_ack_err)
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

  localparam int WORDS = (LINE_W + 31) / 32;

  function automatic logic [LINE_W-1:0] rnd_beat();
    logic [WORDS*32-1:0] beat;
    for (int i = 0; i < WORDS; i++) beat[i*32+:32] = rnd32();
    return beat[LINE_W-1:0];
  endfunction

  // Traffic knobs, in percent
  int src_pct;
  int ack_pct;
  int ack_bad_pct;
  int ack_all_pct;
  int start_pct;
  int replay_pct;
  int oldest_pct;
  int rd_pct;
  int tail_max;
  bit force_replay_oldest;
  bit force_ack_all;

  // Model: every beat taken, by sequence number and beat
  logic [LINE_W-1:0] m_data[SEQ_NUMS*FLIT_BEATS];
  logic [SEQ_W-1:0] m_wr_seq;
  logic [SEQ_W-1:0] m_base;
  int m_beat;
  bit m_moved;
  bit m_ready;

  // Modelled scheduler
  logic [SEQ_W-1:0] s_send;
  bit s_busy;
  logic [SEQ_W-1:0] s_flit;
  int s_next_beat;
  int s_tail;

  // Reads in flight, stage 1 is due in this cycle
  bit p_valid[2];
  logic [SEQ_W-1:0] p_seq[2];
  int p_beat[2];
  logic [LINE_W-1:0] p_data[2];

  int errors;
  int checks;
  int cycles_failed;
  int cov_full;
  int cov_hold_block;
  int cov_ack_err;
  int cov_ack_move;
  int cov_released_read;
  int cov_read_beats;
  int cov_beats;
  int cov_take_last;
  int ack_errs_seen;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endtask

  function automatic logic [TX_W-1:0] slot(logic [SEQ_W-1:0] seq);
    return seq[TX_W-1:0];
  endfunction

  task automatic model_reset();
    m_wr_seq = '0;
    m_base = '0;
    m_beat = 0;
    m_moved = 1'b0;
    m_ready = 1'b0;
    s_send = '0;
    s_busy = 1'b0;
    s_flit = '0;
    s_next_beat = 0;
    s_tail = 0;
    for (int i = 0; i < 2; i++) p_valid[i] = 1'b0;
    tx_in_valid <= 1'b0;
    tx_in_data <= '0;
    rxo_peer_ack_valid <= 1'b0;
    rxo_peer_ack <= '0;
    sch_send_seq <= '0;
    sch_hold_valid <= 1'b0;
    sch_hold_seq <= '0;
    sch_rd_valid <= 1'b0;
    sch_rd_seq <= '0;
    sch_rd_beat <= '0;
  endtask

  // One clock edge: check the cycle that ends, step the model, drive the next
  task automatic model_step();
    int errors_before;
    bit take;
    bit in_window;
    logic [SEQ_W-1:0] span;
    logic [SEQ_W-1:0] wr_next;
    logic [SEQ_W-1:0] base_next;
    bit full_next;
    bit hold_next;
    bit start;
    logic [SEQ_W-1:0] pick;
    logic [SEQ_W-1:0] sent;

    errors_before = errors;
    checks++;

    // Registered outputs
    if (tx_in_ready !== m_ready) fail($sformatf("tx_in_ready %b, model %b", tx_in_ready, m_ready));
    if (txb_wr_seq !== m_wr_seq) fail($sformatf("txb_wr_seq %0d, model %0d", txb_wr_seq, m_wr_seq));
    if (txb_base_seq !== m_base) fail($sformatf("txb_base_seq %0d, model %0d", txb_base_seq, m_base));
    if (txb_ack_moved !== m_moved) fail($sformatf("txb_ack_moved %b, model %b", txb_ack_moved, m_moved));

    // Ack against the window of this cycle
    span = rxo_peer_ack - (m_base - 1'b1);
    in_window = span <= SEQ_W'(sch_send_seq - m_base);
    if (txb_ev_ack_err !== (rxo_peer_ack_valid && !in_window))
      fail($sformatf("txb_ev_ack_err %b for ack %0d, base %0d, next %0d", txb_ev_ack_err,
                     rxo_peer_ack, m_base, sch_send_seq));
    if (txb_ev_ack_err === 1'b1) ack_errs_seen++;
    base_next = m_base;
    if (rxo_peer_ack_valid && in_window && span != 0) base_next = rxo_peer_ack + 1'b1;
    if (rxo_peer_ack_valid && !in_window) cov_ack_err++;
    if (base_next != m_base) cov_ack_move++;

    // Read data two cycles after the request
    if (p_valid[1] && txb_rd_data !== p_data[1])
      fail($sformatf("flit %0d beat %0d read 0x%0h, written 0x%0h", p_seq[1], p_beat[1],
                     txb_rd_data, p_data[1]));
    p_valid[1] = p_valid[0];
    p_seq[1] = p_seq[0];
    p_beat[1] = p_beat[0];
    p_data[1] = p_data[0];
    p_valid[0] = sch_rd_valid;
    p_seq[0] = sch_rd_seq;
    p_beat[0] = int'(sch_rd_beat);
    p_data[0] = m_data[int'(sch_rd_seq)*FLIT_BEATS+int'(sch_rd_beat)];
    if (sch_rd_valid) begin
      cov_read_beats++;
      if (SEQ_W'(sch_rd_seq - m_base) >= SEQ_W'(m_wr_seq - m_base)) cov_released_read++;
    end

    // Intake, with the last-beat strobe in the cycle of the beat
    take = tx_in_valid && tx_in_ready;
    if (txb_take_last !== (take && m_beat == FLIT_BEATS - 1))
      fail($sformatf("txb_take_last %b on beat %0d, taken %b", txb_take_last, m_beat, take));
    if (txb_take_last === 1'b1) cov_take_last++;
    wr_next = m_wr_seq;
    if (take) begin
      cov_beats++;
      if (SEQ_W'(m_wr_seq - m_base) >= TX_FLITS)
        fail($sformatf("beat taken for flit %0d into the slot of held flit %0d", m_wr_seq,
                       m_wr_seq - TX_FLITS));
      if (sch_hold_valid && slot(sch_hold_seq) == slot(m_wr_seq))
        fail($sformatf("beat taken for flit %0d into the slot of flit %0d under read", m_wr_seq,
                       sch_hold_seq));
      m_data[int'(m_wr_seq)*FLIT_BEATS+m_beat] = tx_in_data;
      m_beat++;
      if (m_beat == FLIT_BEATS) begin
        m_beat = 0;
        wr_next = m_wr_seq + 1'b1;
      end
    end

    // Ready rules for the next cycle
    full_next = SEQ_W'(wr_next - m_base) == TX_FLITS;
    hold_next = sch_hold_valid && slot(sch_hold_seq) == slot(wr_next);
    if (full_next) cov_full++;
    if (hold_next && !full_next && SEQ_W'(sch_hold_seq - m_base) >= SEQ_W'(wr_next - m_base))
      cov_hold_block++;

    if (errors != errors_before) cycles_failed++;

    // Source: a beat stays offered until it is taken
    if (!(tx_in_valid && !take)) begin
      tx_in_valid <= rnd(100) < src_pct;
      tx_in_data  <= rnd_beat();
    end

    // Scheduler: finish the flit under read, then maybe start another. A
    // flit is picked from the window of this cycle, as a registered
    // scheduler would, so the peer may release it before its first read.
    sch_rd_valid <= 1'b0;
    if (s_busy) begin
      if (s_next_beat < FLIT_BEATS) begin
        if (rnd(100) < rd_pct) begin
          sch_rd_valid <= 1'b1;
          sch_rd_seq <= s_flit;
          sch_rd_beat <= BEAT_W'(s_next_beat);
          s_next_beat++;
        end
      end else if (s_tail > 0) begin
        s_tail--;
      end else begin
        s_busy = 1'b0;
        sch_hold_valid <= 1'b0;
      end
    end
    if (!s_busy) begin
      start = 1'b0;
      sent = s_send - m_base;
      if (force_replay_oldest) begin
        if (sent != 0) begin
          pick = m_base;
          start = 1'b1;
          force_replay_oldest = 1'b0;
        end
      end else if (rnd(100) < start_pct) begin
        if (s_send != wr_next && (sent == 0 || rnd(100) >= replay_pct)) begin
          pick = s_send;
          s_send = s_send + 1'b1;
          start = 1'b1;
        end else if (sent != 0) begin
          pick = (rnd(100) < oldest_pct) ? m_base : m_base + SEQ_W'(rnd(int'(sent)));
          start = 1'b1;
        end
      end
      if (start) begin
        s_busy = 1'b1;
        s_flit = pick;
        s_next_beat = 0;
        s_tail = rnd(tail_max + 1);
        sch_hold_valid <= 1'b1;
        sch_hold_seq <= pick;
        if (rnd(100) < rd_pct) begin
          sch_rd_valid <= 1'b1;
          sch_rd_seq <= pick;
          sch_rd_beat <= '0;
          s_next_beat = 1;
        end
      end
    end
    sch_send_seq <= s_send;

    // Peer acks for the next cycle's window
    rxo_peer_ack_valid <= 1'b0;
    sent = s_send - base_next;
    if (force_ack_all) begin
      rxo_peer_ack_valid <= 1'b1;
      rxo_peer_ack <= s_send - 1'b1;
      force_ack_all = 1'b0;
    end else if (rnd(100) < ack_pct) begin
      rxo_peer_ack_valid <= 1'b1;
      if (rnd(100) < ack_bad_pct) begin
        if (rnd(2) == 0) rxo_peer_ack <= SEQ_W'(rnd32());
        else rxo_peer_ack <= base_next + sent + SEQ_W'(rnd(SEQ_NUMS - int'(sent) - 1));
      end else if (rnd(100) < ack_all_pct) begin
        rxo_peer_ack <= s_send - 1'b1;
      end else begin
        rxo_peer_ack <= base_next - 1'b1 + SEQ_W'(rnd(int'(sent) + 1));
      end
    end

    m_moved  = base_next != m_base;
    m_wr_seq = wr_next;
    m_base   = base_next;
    m_ready  = !full_next && !hold_next;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step();
    end
  end

  // Outputs during reset
  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      checks++;
      if (tx_in_ready !== 1'b0 || txb_ack_moved !== 1'b0 || txb_wr_seq !== '0 ||
          txb_base_seq !== '0 || txb_ev_ack_err !== 1'b0 || txb_take_last !== 1'b0) begin
        fail("outputs not at reset values during reset");
        cycles_failed++;
      end
    end
  end

  task automatic set_knobs(int src, int ack, int bad, int all, int st, int rep, int old, int rd,
                           int tail);
    src_pct = src;
    ack_pct = ack;
    ack_bad_pct = bad;
    ack_all_pct = all;
    start_pct = st;
    replay_pct = rep;
    oldest_pct = old;
    rd_pct = rd;
    tail_max = tail;
  endtask

  task automatic wait_for_idle_scheduler(int limit);
    int cycles;
    cycles = 0;
    while (s_busy && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (s_busy) fail("scheduler model did not finish its flit");
  endtask

  // Fill the buffer with no acks, then replay the oldest flit slowly and
  // acknowledge every flit in the middle of that read
  task automatic fill_then_release_under_read();
    int cycles;
    set_knobs(100, 0, 0, 0, 100, 0, 0, 100, 0);
    cycles = 0;
    while (!(SEQ_W'(m_wr_seq - m_base) == TX_FLITS && s_send == m_wr_seq && !s_busy) &&
           cycles < 4 * TX_FLITS * FLIT_BEATS + 100) begin
      @(negedge clk);
      cycles++;
    end
    if (SEQ_W'(m_wr_seq - m_base) != TX_FLITS) fail("buffer did not fill");
    set_knobs(100, 0, 0, 0, 0, 0, 0, 100, 0);
    repeat (5) @(negedge clk);
    if (tx_in_ready !== 1'b0) fail("tx_in_ready high with the buffer full");

    rd_pct = 10;
    force_replay_oldest = 1'b1;
    cycles = 0;
    while (!(s_busy && s_next_beat >= 1) && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    force_ack_all = 1'b1;
    repeat (3) @(negedge clk);
    if (m_base != s_send) fail("ack of every sent flit did not release them");
    if (s_busy && tx_in_ready !== 1'b0) fail("tx_in_ready high into the slot under read");
    wait_for_idle_scheduler(50 * FLIT_BEATS);
  endtask

  task automatic random_traffic(int cycles);
    for (int i = 0; i < cycles; i += 200) begin
      set_knobs(20 + rnd(81), rnd(40), rnd(30), rnd(40), 30 + rnd(71), rnd(70), rnd(80),
                30 + rnd(71), rnd(3));
      repeat (200) @(negedge clk);
    end
  endtask

  task automatic reset_in_traffic();
    set_knobs(90, 20, 10, 10, 80, 40, 50, 80, 1);
    repeat (50 + rnd(200)) @(negedge clk);
    rst_n = 1'b0;
    repeat (2 + rnd(3)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101 + 1);
    errors = 0;
    checks = 0;
    cycles_failed = 0;
    cov_full = 0;
    cov_hold_block = 0;
    cov_ack_err = 0;
    cov_ack_move = 0;
    cov_released_read = 0;
    cov_read_beats = 0;
    cov_beats = 0;
    cov_take_last = 0;
    ack_errs_seen = 0;
    force_replay_oldest = 1'b0;
    force_ack_all = 1'b0;
    set_knobs(0, 0, 0, 0, 0, 0, 0, 0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fill_then_release_under_read();
    random_traffic(cycles / 2);
    reset_in_traffic();
    fill_then_release_under_read();
    random_traffic(cycles / 2);
    set_knobs(0, 0, 0, 0, 0, 0, 0, 100, 0);
    wait_for_idle_scheduler(100);
    repeat (4) @(negedge clk);

    $display("tb_link_tx_buf: seed %0d, %0d beats taken, %0d beats read (%0d after release)", seed,
             cov_beats, cov_read_beats, cov_released_read);
    $display("tb_link_tx_buf: %0d full cycles, %0d cycles held for a released read, %0d acks moved, %0d ack errors",
             cov_full, cov_hold_block, cov_ack_move, cov_ack_err);
    if (cov_full == 0 || cov_hold_block == 0 || cov_ack_err == 0 || cov_released_read == 0 ||
        cov_ack_move == 0 || cov_take_last == 0)
      fail("a required case was never reached");
    if (ack_errs_seen != cov_ack_err) fail("ack error pulses differ from the model's count");
    if (errors > cycles_failed) cycles_failed = errors;
    if (checks == 0) cycles_failed = 1;
    $display("tb_link_tx_buf: %0d passed, %0d failed", checks - cycles_failed, cycles_failed);
    $finish;
  end

endmodule
