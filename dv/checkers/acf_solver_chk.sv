// Solver invariants: engine ownership, queue bounds, issue and write order.
module acf_solver_chk #(
    parameter int SLOT_W = 6,
    parameter int SQ_DEPTH = 16,
    parameter int SQ_CNT_W = 5,
    parameter int TS_W = 8,
    parameter int BEAT_W = 5,
    parameter int SYN_DELAY = 4,
    parameter int K_CHIEN = 66
) (
    input logic clk,
    input logic rst_n,
    input logic rec_iter,
    input logic [SLOT_W-1:0] rec_slot,
    input logic [TS_W-1:0] rec_vts,
    input logic [BEAT_W-1:0] rec_k,
    input logic [1:0] eng_load,
    input logic [1:0] eng_busy,
    input logic [1:0] eng_done,
    input logic [1:0] eng_release,
    input logic [SLOT_W-1:0] eng0_slot,
    input logic [SLOT_W-1:0] eng1_slot,
    input logic q_push,
    input logic q_pop,
    input logic [SQ_CNT_W-1:0] q_count,
    input logic res_valid,
    input logic wr_en,
    input logic [SLOT_W-1:0] wr_slot,
    input logic rd_en,
    input logic [SLOT_W-1:0] rd_slot
);

  localparam int SLOTS = 1 << SLOT_W;

  // Handshakes and bounds
  for (genvar eng = 0; eng < 2; eng++) begin : g_eng
    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n) eng_load[eng] |-> !eng_busy[eng] || eng_release[eng]);
    a_release_done :
    assert property (@(posedge clk) disable iff (!rst_n) eng_release[eng] |-> eng_done[eng]);
    a_done_released :
    assert property (@(posedge clk) disable iff (!rst_n) eng_done[eng] && !eng_done[1-eng] |-> eng_release[eng]);
  end

  a_q_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_push && !q_pop |-> q_count < SQ_CNT_W'(SQ_DEPTH));
  a_q_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count <= SQ_CNT_W'(SQ_DEPTH));
  a_q_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> q_count != '0);
  a_idle_engine :
  assert property (@(posedge clk) disable iff (!rst_n) q_count != '0 |-> eng_busy == 2'b11);
  a_result_written :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |=> wr_en);

  c_both_done :
  cover property (@(posedge clk) disable iff (!rst_n) eng_done == 2'b11);
  c_queue_half :
  cover property (@(posedge clk) disable iff (!rst_n) q_count >= SQ_CNT_W'(SQ_DEPTH / 2));

  // Arrival order model
  int unsigned cycle;
  logic bypassed;
  int unsigned issued;
  int unsigned arrival_cycle[$];
  logic [SLOT_W-1:0] arrival_slot[$];
  int unsigned eng_serial[2];
  logic [1:0] check_slot;
  logic [SLOT_W-1:0] expect_slot[2];
  logic [SLOTS-1:0] pending;
  int unsigned peak_count;
  int unsigned worst_wait;
  int unsigned late_reads;
  int unsigned both_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_cycle.delete();
      arrival_slot.delete();
      pending <= '0;
      check_slot <= '0;
      issued = 0;
    end else begin
      cycle++;
      if (q_count > peak_count) peak_count = q_count;

      // Older word first, judged before this cycle's loads
      if (eng_done == 2'b11) begin
        both_done++;
        if (eng_release[eng_serial[0] < eng_serial[1] ? 0 : 1] !== 1'b1) begin
          $error("younger word written first");
        end
      end

      // Issue in arrival order, engine 0 first
      check_slot <= '0;
      bypassed = 1'b0;
      for (int eng = 0; eng < 2; eng++) begin
        if (eng_load[eng]) begin
          int unsigned arrived;
          if (arrival_slot.size() != 0) begin
            expect_slot[eng] <= arrival_slot.pop_front();
            arrived = arrival_cycle.pop_front();
          end else begin
            if (!rec_iter || bypassed) $error("engine %0d loaded with no word waiting", eng);
            expect_slot[eng] <= rec_slot;
            arrived = cycle;
            bypassed = 1'b1;
          end
          check_slot[eng] <= 1'b1;
          eng_serial[eng] = issued;
          issued++;
          if (cycle - arrived > worst_wait) worst_wait = cycle - arrived;
        end
      end
      if (rec_iter && !bypassed) begin
        arrival_slot.push_back(rec_slot);
        arrival_cycle.push_back(cycle);
      end
      if (rec_iter && pending[rec_slot]) $error("slot %0d reused before its locator was written", rec_slot);
      if (check_slot[0] && eng0_slot != expect_slot[0]) $error("engine 0 issued slot %0d out of order", eng0_slot);
      if (check_slot[1] && eng1_slot != expect_slot[1]) $error("engine 1 issued slot %0d out of order", eng1_slot);

      // One write per iterated word
      if (rec_iter) pending[rec_slot] <= 1'b1;
      if (wr_en) begin
        if (!pending[wr_slot]) $error("slot %0d written without a waiting word", wr_slot);
        pending[wr_slot] <= 1'b0;
      end
      if (rd_en && pending[rd_slot] && !(wr_en && wr_slot == rd_slot)) late_reads++;
    end
  end

  // Timing expected by the solver timing analysis (+solver_expect=FILE), one
  // line per iterated word in order: the wait from record to load and the
  // locator write cycle after V
  string expect_path;
  bit expect_on;
  int expect_wait[$];
  int expect_write[$];

  initial begin
    expect_on = $value$plusargs("solver_expect=%s", expect_path);
    if (expect_on) begin
      int fd;
      int line_no;
      string line;
      fd = $fopen(expect_path, "r");
      if (fd == 0) $fatal(1, "acf_solver_chk: cannot open %s", expect_path);
      line_no = 0;
      while ($fgets(line, fd) != 0) begin
        int wait_cycles;
        int write_cycle;
        int fields;
        bit bad;
        line_no++;
        if (line.len() == 0 || line[0] == "#" || line == "\n") continue;

        // Exactly two whole numbers
        fields = 0;
        bad = 1'b0;
        for (int i = 0; i < line.len(); i++) begin
          if (line[i] inside {" ", "\t", "\n", "\r"}) continue;
          if (!(line[i] inside {["0" : "9"], "-"})) bad = 1'b1;
          if (i == 0 || line[i-1] inside {" ", "\t"}) fields++;
        end
        if (bad || fields != 2 || $sscanf(line, "%d %d", wait_cycles, write_cycle) != 2) begin
          $fatal(1, "acf_solver_chk: %s:%0d: cannot parse %s", expect_path, line_no, line);
        end
        expect_wait.push_back(wait_cycles);
        expect_write.push_back(write_cycle);
      end
      $fclose(fd);
      if (expect_wait.size() == 0) $fatal(1, "acf_solver_chk: no words in %s", expect_path);
    end
  end

  // Word timing. V is the record cycle less the word's beats and the
  // syndrome delay, which holds when the record keeps a fixed distance from
  // the word's own V field and the Chien read comes at V + K_CHIEN.
  int word_cycle;
  int word_count;
  int word_vts_offset;
  int word_of_slot[SLOTS];
  int word_v[$];
  int word_arrival[$];
  int word_wait[$];
  bit word_read[$];
  int word_waiting[$];
  int compared;
  int differences;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_cycle = 0;
      word_waiting.delete();
    end else if (expect_on) begin
      word_cycle++;

      if (rec_iter) begin
        int v;
        int offset;
        v = word_cycle - int'(rec_k) - SYN_DELAY + 1;
        offset = (v - int'(rec_vts)) & ((1 << TS_W) - 1);
        if (word_count == 0) word_vts_offset = offset;
        if (offset != word_vts_offset) begin
          $error("acf_solver_chk: word %0d: record %0d cycles off its V field", word_count, offset - word_vts_offset);
          differences++;
        end
        word_of_slot[rec_slot] = word_count;
        word_v.push_back(v);
        word_arrival.push_back(word_cycle);
        word_wait.push_back(-1);
        word_read.push_back(1'b0);
        word_waiting.push_back(word_count);
        word_count++;
      end

      for (int eng = 0; eng < 2; eng++) begin
        if (eng_load[eng] && word_waiting.size() != 0) begin
          int word;
          word = word_waiting.pop_front();
          word_wait[word] = word_cycle - word_arrival[word];
        end
      end

      if (rd_en && word_of_slot[rd_slot] < word_count && !word_read[word_of_slot[rd_slot]]) begin
        int word;
        word = word_of_slot[rd_slot];
        word_read[word] = 1'b1;
        if (word_cycle != word_v[word] + K_CHIEN) begin
          $error("acf_solver_chk: word %0d read at V + %0d", word, word_cycle - word_v[word]);
          differences++;
        end
      end

      if (wr_en) begin
        int word;
        int write_cycle;
        word = word_of_slot[wr_slot];
        write_cycle = word_cycle - word_v[word];
        if (word >= expect_wait.size()) begin
          $error("acf_solver_chk: word %0d written, %s has %0d words", word, expect_path, expect_wait.size());
          differences++;
        end else if (word_wait[word] != expect_wait[word] || write_cycle != expect_write[word]) begin
          $error("acf_solver_chk: word %0d waits %0d and is written at V + %0d, the analysis has %0d and V + %0d",
                 word, word_wait[word], write_cycle, expect_wait[word], expect_write[word]);
          differences++;
        end
        compared++;
      end
    end
  end

  final begin
    $display("acf_solver_chk: peak queue occupancy %0d of %0d, worst wait %0d cycles, %0d double finishes, %0d reads before write",
             peak_count, SQ_DEPTH, worst_wait, both_done, late_reads);
    if (expect_on) begin
      $display("acf_solver_chk: %0d of %0d words compared with %s, %0d differences", compared, expect_wait.size(),
               expect_path, differences);
      if (compared != expect_wait.size() || differences != 0) $error("acf_solver_chk: timing differs from %s", expect_path);
    end
  end

endmodule

bind acf_solver acf_solver_chk #(
    .SLOT_W  (SLOT_W),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_CNT_W(SQ_CNT_W),
    .TS_W(TS_W),
    .BEAT_W(BEAT_W),
    .SYN_DELAY(SYN_DELAY),
    .K_CHIEN(K_CHIEN)
) u_solver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rec_iter(slv_in_iter),
    .rec_slot(syn_rec_desc[WD_SLOT+:SLOT_W]),
    .rec_vts(syn_rec_desc[WD_VTS+:TS_W]),
    .rec_k(syn_rec_desc[WD_K+:BEAT_W]),
    .eng_load(slv_eng_load),
    .eng_busy(slv_eng_busy),
    .eng_done(slv_eng_done),
    .eng_release(slv_eng_release),
    .eng0_slot(slv_eng_slot_q[0]),
    .eng1_slot(slv_eng_slot_q[1]),
    .q_push(slv_q_push),
    .q_pop(slv_q_pop),
    .q_count(slv_q_count_q),
    .res_valid(slv_res_valid),
    .wr_en(slv_wr_en_s1),
    .wr_slot(slv_wr_slot_s1),
    .rd_en(chn_lb_rd_en),
    .rd_slot(chn_lb_rd_slot)
);
