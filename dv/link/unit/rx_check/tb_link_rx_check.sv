// Receive check testbench: line traffic from the CRC vector generator's flits,
// with a cycle model of gate requests, row writes, results and stray events
module tb_link_rx_check;

`ifdef TB_FORMAL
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
  logic line_rx_valid = 1'b0;
  logic line_rx_sof = 1'b0;
  logic [LINE_W-1:0] line_rx_data = '0;
  logic line_rx_poison = 1'b0;
  logic rxc_gate_valid;
  logic [SEQ_W-1:0] rxc_gate_seq;
  logic rxo_gate_ok = 1'b0;
  logic rxc_wr_valid;
  logic [RX_ROW_W-1:0] rxc_wr_row;
  logic [OUT_W-1:0] rxc_wr_data;
  logic rxc_res_valid;
  logic [RES_W-1:0] rxc_res;
  logic rxc_ev_stray;

  acf_link_rx_check #(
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
      .line_rx_valid(line_rx_valid),
      .line_rx_sof(line_rx_sof),
      .line_rx_data(line_rx_data),
      .line_rx_poison(line_rx_poison),
      .rxc_gate_valid(rxc_gate_valid),
      .rxc_gate_seq(rxc_gate_seq),
      .rxo_gate_ok(rxo_gate_ok),
      .rxc_wr_valid(rxc_wr_valid),
      .rxc_wr_row(rxc_wr_row),
      .rxc_wr_data(rxc_wr_data),
      .rxc_res_valid(rxc_res_valid),
      .rxc_res(rxc_res),
      .rxc_ev_stray(rxc_ev_stray)
  );

  always #5 clk = ~clk;

  // Flits from the generator
  int flit_count;
  logic [LINE_W-1:0] flit_beat[$];
  bit flit_crc_ok[$];
  int next_flit = 0;

  // Expected outputs by cycle
  longint cycle = 0;
  logic [SEQ_W-1:0] exp_gate[longint];
  logic [RX_ROW_W+OUT_W-1:0] exp_wr[longint];
  logic [RES_W-1:0] exp_res[longint];
  logic [RES_W-1:0] exp_res_mask[longint];
  bit exp_stray[longint];
  bit gate_plan[longint];
  int gate_ok_pct = 50;

  // Model state
  bit m_in_flit;
  bit m_seen_sof;
  int m_beat;
  bit m_written;
  bit m_poisoned;
  bit m_crc_ok;
  int m_slot;
  logic [RES_W-1:0] m_fields;
  logic [LINE_W-1:0] m_even;

  int passed = 0;
  int failed = 0;
  int results_good = 0;
  int results_bad = 0;
  int results_written = 0;
  int rows_seen = 0;
  int strays_seen = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [LINE_W-1:0] clean(input logic [LINE_W-1:0] data, input int index);
    logic [LINE_W-1:0] result = data;
    if (index == 0) result[HDR_W-1:0] = '0;
    if (index == FLIT_BEATS - 1) result[LINE_W-1-:CRC_W] = '0;
    return result;
  endfunction

  function automatic logic [RES_W-1:0] header_fields(input logic [LINE_W-1:0] beat0);
    logic [RES_W-1:0] fields = '0;
    fields[RES_TYPE+:HDR_TYPE_W] = beat0[HDR_TYPE+:HDR_TYPE_W];
    fields[RES_INIT_SEEN] = beat0[HDR_INIT_SEEN];
    fields[RES_REQ_VALID] = beat0[HDR_REQ_VALID];
    fields[RES_REQ_KIND] = beat0[HDR_REQ_KIND];
    fields[RES_SEQ+:SEQ_W] = beat0[HDR_SEQ+:SEQ_W];
    fields[RES_ACK+:SEQ_W] = beat0[HDR_ACK+:SEQ_W];
    fields[RES_REQ_SEQ+:SEQ_W] = beat0[HDR_REQ_SEQ+:SEQ_W];
    return fields;
  endfunction

  function automatic void expect_result(input longint at, input bit good, input bit written,
                                        input logic [RES_W-1:0] fields);
    logic [RES_W-1:0] res = fields;
    logic [RES_W-1:0] mask = '1;
    res[RES_GOOD] = good;
    res[RES_WRITTEN] = written;
    if (!good) begin
      mask = '0;
      mask[RES_GOOD] = 1'b1;
      mask[RES_WRITTEN] = 1'b1;
    end
    exp_res[at] = res;
    exp_res_mask[at] = mask;
  endfunction

  // Model of one beat taken at the port in cycle a
  function automatic void model_beat(input longint a, input bit sof, input logic [LINE_W-1:0] data,
                                     input bit poison, input bit crc_ok);
    if (sof) begin
      bit payload = data[HDR_TYPE+:HDR_TYPE_W] == TYPE_PAYLOAD;
      if (m_in_flit) expect_result(a + 3, 1'b0, m_written, '0);
      if (payload) exp_gate[a+1] = data[HDR_SEQ+:SEQ_W];
      m_in_flit = 1;
      m_seen_sof = 1;
      m_beat = 1;
      m_written = payload && gate_plan[a+1];
      m_poisoned = poison;
      m_crc_ok = crc_ok;
      m_slot = int'(data[HDR_SEQ+:SEQ_W]) % RX_FLITS;
      m_fields = header_fields(data);
      m_even = clean(data, 0);
    end else if (m_in_flit) begin
      int index = m_beat;
      m_poisoned |= poison;
      if (index % 2 == 0) begin
        m_even = clean(data, index);
      end else if (m_written) begin
        logic [RX_ROW_W-1:0] row = RX_ROW_W'(m_slot * ROWS_PER_FLIT + index / 2);
        exp_wr[a+2] = {row, clean(data, index), m_even};
      end
      m_beat++;
      if (index == FLIT_BEATS - 1) begin
        m_in_flit = 0;
        expect_result(a + 3, !m_poisoned && m_crc_ok, m_written, m_fields);
      end
    end else if (m_seen_sof) begin
      exp_stray[a+2] = 1;
    end
  endfunction

  // Compare the outputs of the current cycle, just before its closing edge
  task automatic compare();
    if (exp_gate.exists(cycle)) begin
      check(rxc_gate_valid === 1'b1 && rxc_gate_seq === exp_gate[cycle], $sformatf(
            "gate %b seq %0d, expected seq %0d", rxc_gate_valid, rxc_gate_seq, exp_gate[cycle]));
      exp_gate.delete(cycle);
    end else if (rxc_gate_valid !== 1'b0) begin
      check(0, "gate request not expected");
    end

    if (exp_wr.exists(cycle)) begin
      check(rxc_wr_valid === 1'b1 && {rxc_wr_row, rxc_wr_data} === exp_wr[cycle], $sformatf(
            "row write %b row %0d, expected row %0d%s",
            rxc_wr_valid,
            rxc_wr_row,
            exp_wr[cycle][RX_ROW_W+OUT_W-1:OUT_W],
            rxc_wr_data === exp_wr[cycle][OUT_W-1:0] ? "" : ", data differs"
            ));
      exp_wr.delete(cycle);
      rows_seen++;
    end else if (rxc_wr_valid !== 1'b0) begin
      check(0, $sformatf("row write to %0d not expected", rxc_wr_row));
    end

    if (exp_res.exists(cycle)) begin
      check(
          rxc_res_valid === 1'b1 &&
                (rxc_res & exp_res_mask[cycle]) === (exp_res[cycle] & exp_res_mask[cycle]),
          $sformatf("result %b %h, expected %h", rxc_res_valid, rxc_res, exp_res[cycle]));
      if (exp_res[cycle][RES_GOOD]) results_good++;
      else results_bad++;
      if (exp_res[cycle][RES_WRITTEN]) results_written++;
      exp_res.delete(cycle);
      exp_res_mask.delete(cycle);
    end else if (rxc_res_valid !== 1'b0) begin
      check(0, "result not expected");
    end

    if (exp_stray.exists(cycle)) begin
      check(rxc_ev_stray === 1'b1, "stray event missing");
      exp_stray.delete(cycle);
      strays_seen++;
    end else if (rxc_ev_stray !== 1'b0) begin
      check(0, "stray event not expected");
    end
  endtask

  // One cycle: drive the port, run the model, compare, move to the next edge
  task automatic tick(input bit valid, input bit sof, input logic [LINE_W-1:0] data,
                      input bit poison, input bit crc_ok);
    gate_plan[cycle+1] = ($urandom_range(99) < gate_ok_pct);
    if (!gate_plan.exists(cycle)) gate_plan[cycle] = 1'b0;
    rxo_gate_ok = gate_plan[cycle];
    line_rx_valid = valid;
    line_rx_sof = valid ? sof : 1'($urandom_range(1));
    line_rx_data = data;
    line_rx_poison = valid ? poison : 1'($urandom_range(1));
    if (valid && rst_n) model_beat(cycle, sof, data, poison, crc_ok);
    #4;
    compare();
    gate_plan.delete(cycle - 1);
    @(posedge clk);
    cycle++;
    #1;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick(1'b0, 1'b0, random_beat(), 1'b0, 1'b0);
  endtask

  function automatic logic [LINE_W-1:0] random_beat();
    logic [LINE_W-1:0] beat;
    for (int i = 0; i < LINE_W; i += 32) beat[i+:32] = $urandom;
    return beat;
  endfunction

  // Send the first `beats` beats of the next flit, with gaps and a poisoned beat
  task automatic send_flit(input int beats, input int gap_pct, input int poison_at);
    int f = next_flit;
    next_flit = (next_flit + 1) % flit_count;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) < gap_pct) tick(1'b0, 1'b0, random_beat(), 1'b0, 1'b0);
      tick(1'b1, b == 0, flit_beat[f*FLIT_BEATS+b], b == poison_at, flit_crc_ok[f]);
    end
  endtask

  task automatic send_strays(input int beats);
    repeat (beats) tick(1'b1, 1'b0, random_beat(), 1'($urandom_range(1)), 1'b0);
  endtask

  // Assert reset in the middle of the current cycle and release it at a
  // falling edge a few cycles later
  task automatic reset_now(input int cycles);
    #2 rst_n = 1'b0;
    m_in_flit  = 0;
    m_seen_sof = 0;
    foreach (exp_gate[c]) if (c >= cycle) exp_gate.delete(c);
    foreach (exp_wr[c]) if (c >= cycle) exp_wr.delete(c);
    foreach (exp_res[c])
      if (c >= cycle) begin
        exp_res.delete(c);
        exp_res_mask.delete(c);
      end
    foreach (exp_stray[c]) if (c >= cycle) exp_stray.delete(c);
    #1;
    check(!rxc_wr_valid && !rxc_res_valid && !rxc_ev_stray && !rxc_gate_valid,
          "outputs not cleared by reset");
    @(posedge clk);
    cycle++;
    #1;
    repeat (cycles - 1) begin
      line_rx_valid = 1'($urandom_range(1));
      line_rx_sof   = 1'($urandom_range(1));
      @(posedge clk);
      cycle++;
      #1;
    end
    line_rx_valid = 1'b0;
    @(negedge clk) rst_n = 1'b1;
    @(posedge clk);
    cycle++;
    #1;
  endtask

  // The line records of this build's size; the other records are skipped
  task automatic load_vectors(input string path);
    int fd;
    string kind;
    string rest;
    bit ours;
    int line_w;
    int flit_beats;
    int crc_w;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    ours = 1'b0;
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "vector file ends without an end record");
      if (kind == "end") break;
      if (kind == "size") begin
        if ($fscanf(fd, "%d %d %d", line_w, flit_beats, crc_w) != 3) $fatal(1, "short size record");
        ours = line_w == LINE_W && flit_beats == FLIT_BEATS && crc_w == CRC_W;
      end else if (ours && kind == "line") begin
        int ok;
        if ($fscanf(fd, "%d", ok) != 1) $fatal(1, "short line record %0d", flit_crc_ok.size());
        flit_crc_ok.push_back(ok != 0);
        for (int b = 0; b < FLIT_BEATS; b++) begin
          logic [LINE_W-1:0] beat;
          if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "short line record %0d", flit_crc_ok.size());
          flit_beat.push_back(beat);
        end
      end else begin
        void'($fgets(rest, fd));
      end
    end
    $fclose(fd);
    flit_count = flit_crc_ok.size();
    if (flit_count < 1) $fatal(1, "no line records for this size in %s", path);
  endtask

  initial begin
    string path;
    int seed;
    int rounds;
    int gap_pct;
    int pick;
    seed   = 1;
    rounds = 2500;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    load_vectors(path);
    void'($urandom(seed));

    #1;
    repeat (3) @(posedge clk);
    #1;
    @(negedge clk) rst_n = 1'b1;
    @(posedge clk);
    #1;

    // Beats before the first SOF are not counted, then the examples and a
    // back-to-back run
    send_strays(FLIT_BEATS + 1);
    for (int i = 0; i < 6; i++) send_flit(FLIT_BEATS, 0, -1);
    send_strays(2);

    // Every cut point, back to back and with the cutting SOF after a gap
    for (int beats = 1; beats < FLIT_BEATS; beats++) begin
      send_flit(beats, 0, -1);
      send_flit(FLIT_BEATS, 0, -1);
      send_flit(beats, 0, -1);
      idle(2);
      send_flit(FLIT_BEATS, 30, -1);
    end

    // Poison on each beat, and an all-gated run
    for (int b = 0; b < FLIT_BEATS; b++) send_flit(FLIT_BEATS, 0, b);
    gate_ok_pct = 100;
    for (int i = 0; i < 4; i++) send_flit(FLIT_BEATS, 0, -1);
    gate_ok_pct = 0;
    for (int i = 0; i < 2; i++) send_flit(FLIT_BEATS, 0, -1);

    // Reset after each beat of a flit, then the rest of the flit
    for (int beats = 1; beats < FLIT_BEATS; beats++) begin
      gate_ok_pct = 100;
      send_flit(beats, 0, -1);
      reset_now(1 + beats % 3);
      send_strays(FLIT_BEATS - beats);
      send_flit(FLIT_BEATS, 0, -1);
    end

    // Random mix
    for (int round = 0; round < rounds; round++) begin
      pick = $urandom_range(99);
      if (round % 200 == 0) gate_ok_pct = $urandom_range(100);
      gap_pct = ($urandom_range(3) == 0) ? $urandom_range(60) : 0;
      if (pick < 70) begin
        send_flit(FLIT_BEATS, gap_pct, ($urandom_range(9) == 0) ? $urandom_range(FLIT_BEATS - 1
                  ) : -1);
      end else if (pick < 80) begin
        send_flit($urandom_range(FLIT_BEATS - 1, 1), gap_pct, -1);
        send_flit(FLIT_BEATS, gap_pct, -1);
      end else if (pick < 88) begin
        send_strays($urandom_range(3, 1));
      end else if (pick < 97) begin
        idle($urandom_range(4, 1));
      end else if (pick < 98) begin
        send_flit($urandom_range(FLIT_BEATS - 1, 1), gap_pct, -1);
        reset_now($urandom_range(3, 1));
        send_strays($urandom_range(FLIT_BEATS - 1));
      end else begin
        send_flit(FLIT_BEATS, 0, -1);
        send_flit(FLIT_BEATS, 0, -1);
      end
    end
    idle(8);

    if (exp_gate.num() + exp_wr.num() + exp_res.num() + exp_stray.num() != 0) begin
      check(0, "expected outputs left over");
    end
    if (results_good == 0 || results_bad == 0 || results_written == 0 || rows_seen == 0 ||
        strays_seen == 0) begin
      check(0, "traffic did not reach every kind of output");
    end
    $display("results %0d good, %0d bad, %0d written; %0d rows, %0d stray beats", results_good,
             results_bad, results_written, rows_seen, strays_seen);
    $display("tb_link_rx_check: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link_rx_check failed");
    $finish;
  end

endmodule
