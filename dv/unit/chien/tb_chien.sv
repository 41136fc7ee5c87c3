// Chien and Forney units together, fed real locators with expected roots, rows and verdicts.
module tb_chien;

  localparam integer SYM_W = 10;
  localparam integer LANES = 32;
  localparam integer T_MAX = 15;
  localparam integer N_MAX = 544;
  localparam integer FIELD_POLY = 'h409;
`ifdef TB_FCR1
  localparam integer FCR = 1;
`else
  localparam integer FCR = 0;
`endif

  `include "acf_defs.vh"

  localparam integer MAX_EVENTS = 8192;
  localparam integer MAX_EXPECT = 8192;
  localparam integer ENTRY_FIELDS = 4;
  localparam integer KIND_END = 0;
  localparam integer KIND_RECORD = 1;
  localparam integer KIND_SLOT = 2;
  localparam integer MAX_REPORTS = 20;
  localparam integer TIGHT_SLACK = 2;

  reg clk;
  reg rst_n;
  reg [TS_W-1:0] ing_ts_now;
  reg syn_rec_valid;
  reg [WD_W-1:0] syn_rec_desc;
  wire chn_lb_rd_en;
  wire [SLOT_W-1:0] chn_lb_rd_slot;
  reg [LB_W-1:0] slv_lb_rd_data;
  reg slv_lb_rd_written;
  wire chn_fq_push;
  wire [ROW_W-1:0] chn_fq_row;
  wire [T_W-1:0] chn_fq_t;
  wire [LCNT_W-1:0] chn_fq_count;
  wire [LANES*FE_W-1:0] chn_fq_entries;
  wire chn_vrd_valid;
  wire [SEQ_W-1:0] chn_vrd_seq;
  wire chn_vrd_ok;
  wire fny_err_wr;
  wire [ROW_W-1:0] fny_err_row;
  wire [DATA_W-1:0] fny_err_data;

  acf_chien #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR)
  ) u_chien (
      .clk(clk),
      .rst_n(rst_n),
      .ing_ts_now(ing_ts_now),
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .chn_lb_rd_en(chn_lb_rd_en),
      .chn_lb_rd_slot(chn_lb_rd_slot),
      .slv_lb_rd_data(slv_lb_rd_data),
      .slv_lb_rd_written(slv_lb_rd_written),
      .chn_fq_push(chn_fq_push),
      .chn_fq_row(chn_fq_row),
      .chn_fq_t(chn_fq_t),
      .chn_fq_count(chn_fq_count),
      .chn_fq_entries(chn_fq_entries),
      .chn_vrd_valid(chn_vrd_valid),
      .chn_vrd_seq(chn_vrd_seq),
      .chn_vrd_ok(chn_vrd_ok)
  );

  acf_forney #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR)
  ) u_forney (
      .clk(clk),
      .rst_n(rst_n),
      .chn_fq_push(chn_fq_push),
      .chn_fq_row(chn_fq_row),
      .chn_fq_t(chn_fq_t),
      .chn_fq_count(chn_fq_count),
      .chn_fq_entries(chn_fq_entries),
      .fny_err_wr(fny_err_wr),
      .fny_err_row(fny_err_row),
      .fny_err_data(fny_err_data)
  );

  // Stimulus and expectations
  integer ev_kind[MAX_EVENTS];
  integer ev_cycle[MAX_EVENTS];
  reg [WD_W-1:0] ev_desc[MAX_EVENTS];
  reg [LB_W-1:0] ev_entry[MAX_EVENTS];
  reg [SLOT_W-1:0] ev_slot[MAX_EVENTS];
  integer ev_count;

  integer push_cycle[MAX_EXPECT];
  integer push_deadline[MAX_EXPECT];
  integer push_row[MAX_EXPECT];
  integer push_t[MAX_EXPECT];
  integer push_count[MAX_EXPECT];
  reg [LANES*FE_W-1:0] push_entries[MAX_EXPECT];
  integer push_total;

  integer vrd_cycle[MAX_EXPECT];
  integer vrd_deadline[MAX_EXPECT];
  integer vrd_seq[MAX_EXPECT];
  integer vrd_ok[MAX_EXPECT];
  integer vrd_total;

  integer row_cycle[MAX_EXPECT];
  integer row_deadline[MAX_EXPECT];
  integer row_index[MAX_EXPECT];
  integer row_start[MAX_EXPECT];
  integer row_beat[MAX_EXPECT];
  reg [DATA_W-1:0] row_data[MAX_EXPECT];
  integer row_total;

  integer occ_cycle[MAX_EXPECT];
  integer occ_queue[MAX_EXPECT];
  integer occ_gather[MAX_EXPECT];
  integer occ_total;

  string vector_dir;
  integer last_cycle;
  integer reset_cycle;
  integer reset_length;
  reg running;

  function automatic integer open_vectors(input string name);
    integer fd;
    fd = $fopen({vector_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", vector_dir, name);
    return fd;
  endfunction

  function automatic integer next_int(input integer fd);
    integer value;
    integer got;
    got = $fscanf(fd, "%d", value);
    if (got != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  task automatic load_events();
    integer fd;
    integer kind;
    integer index;
    integer value;
    fd = open_vectors("events.txt");
    ev_count = 0;
    kind = next_int(fd);
    while (kind != KIND_END) begin
      ev_kind[ev_count]  = kind;
      ev_cycle[ev_count] = next_int(fd);
      ev_desc[ev_count]  = {WD_W{1'b0}};
      ev_entry[ev_count] = {LB_W{1'b0}};
      if (kind == KIND_RECORD) begin
        ev_desc[ev_count][WD_SEQ+:SEQ_W] = SEQ_W'(next_int(fd));
        ev_desc[ev_count][WD_VTS+:TS_W] = TS_W'(next_int(fd));
        ev_desc[ev_count][WD_K+:BEAT_W] = BEAT_W'(next_int(fd));
        ev_desc[ev_count][WD_ROW+:ROW_W] = ROW_W'(next_int(fd));
        ev_desc[ev_count][WD_N+:N_W] = N_W'(next_int(fd));
        ev_desc[ev_count][WD_T+:T_W] = T_W'(next_int(fd));
        ev_desc[ev_count][WD_LIM+:T_W] = T_W'(next_int(fd));
        ev_desc[ev_count][WD_DET] = 1'(next_int(fd));
        ev_desc[ev_count][WD_B+:BEAT_W] = BEAT_W'(next_int(fd));
        ev_desc[ev_count][WD_PAD+:LANE_W] = LANE_W'(next_int(fd));
        ev_desc[ev_count][WD_CUT] = 1'(next_int(fd));
        ev_desc[ev_count][WD_F+:F_W] = F_W'(next_int(fd));
        ev_desc[ev_count][WD_ITER] = 1'(next_int(fd));
        ev_desc[ev_count][WD_SLOT+:SLOT_W] = SLOT_W'(next_int(fd));
      end else begin
        ev_slot[ev_count] = SLOT_W'(next_int(fd));
        ev_entry[ev_count][LB_OK] = 1'(next_int(fd));
        ev_entry[ev_count][LB_LEN+:L_W] = L_W'(next_int(fd));
        for (index = 0; index <= NSYN; index++) begin
          value = next_int(fd);
          ev_entry[ev_count][LB_LAM+index*SYM_W+:SYM_W] = SYM_W'(value);
        end
        for (index = 0; index < NSYN; index++) begin
          value = next_int(fd);
          ev_entry[ev_count][LB_OMG+index*SYM_W+:SYM_W] = SYM_W'(value);
        end
      end
      ev_count++;
      kind = next_int(fd);
    end
    $fclose(fd);
  endtask

  task automatic load_expected();
    integer fd;
    integer index;
    integer lane;
    fd = open_vectors("pushes.txt");
    push_total = 0;
    while (next_int(
        fd
    ) != KIND_END) begin
      push_cycle[push_total] = next_int(fd);
      push_deadline[push_total] = next_int(fd);
      push_row[push_total] = next_int(fd);
      push_t[push_total] = next_int(fd);
      push_count[push_total] = next_int(fd);
      push_entries[push_total] = {(LANES * FE_W) {1'b0}};
      for (index = 0; index < push_count[push_total]; index++) begin
        push_entries[push_total][index*FE_W+FE_LANE+:LANE_W] = LANE_W'(next_int(fd));
        push_entries[push_total][index*FE_W+FE_DEG+:N_W] = N_W'(next_int(fd));
        push_entries[push_total][index*FE_W+FE_OMG+:SYM_W] = SYM_W'(next_int(fd));
        push_entries[push_total][index*FE_W+FE_ODD+:SYM_W] = SYM_W'(next_int(fd));
      end
      push_total++;
    end
    $fclose(fd);

    fd = open_vectors("verdicts.txt");
    vrd_total = 0;
    while (next_int(
        fd
    ) != KIND_END) begin
      vrd_cycle[vrd_total] = next_int(fd);
      vrd_deadline[vrd_total] = next_int(fd);
      vrd_seq[vrd_total] = next_int(fd);
      vrd_ok[vrd_total] = next_int(fd);
      vrd_total++;
    end
    $fclose(fd);

    fd = open_vectors("rows.txt");
    row_total = 0;
    while (next_int(
        fd
    ) != KIND_END) begin
      row_cycle[row_total] = next_int(fd);
      row_deadline[row_total] = next_int(fd);
      row_start[row_total] = next_int(fd);
      row_beat[row_total] = next_int(fd);
      row_index[row_total] = next_int(fd);
      for (lane = 0; lane < LANES; lane++) begin
        row_data[row_total][lane*SYM_W+:SYM_W] = SYM_W'(next_int(fd));
      end
      row_total++;
    end
    $fclose(fd);

    // Forney occupancies expected by the timing analysis, for replayed words
    fd = open_vectors("occupancy.txt");
    occ_total = 0;
    while (next_int(
        fd
    ) != KIND_END) begin
      occ_cycle[occ_total]  = next_int(fd);
      occ_queue[occ_total]  = next_int(fd);
      occ_gather[occ_total] = next_int(fd);
      occ_total++;
    end
    $fclose(fd);

    fd = open_vectors("reset.txt");
    reset_cycle = next_int(fd);
    reset_length = next_int(fd);
    $fclose(fd);
  endtask

  // Locator buffer read port
  reg [LB_W-1:0] lb_entry[SLOTS];
  reg lb_written[SLOTS];

  // Scoreboard
  integer cycle;
  integer ev_next;
  integer push_next;
  integer vrd_next;
  integer row_next;
  integer occ_next;
  integer failures;
  integer checks;
  integer failed_checks;
  integer failures_before;
  integer worst_row_slack;
  integer peak_schedule;
  integer peak_queue;
  integer peak_gather;
  integer index;
  integer lane_count;

  task automatic fail(input string what);
    failures++;
    if (failures <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check_push();
    if (push_next >= push_total) begin
      fail("push not expected");
      return;
    end
    checks++;
    if (cycle != push_cycle[push_next])
      fail($sformatf("push %0d at cycle %0d, expected %0d", push_next, cycle, push_cycle[push_next]
           ));
    if (cycle > push_deadline[push_next]) fail($sformatf("push %0d after its deadline", push_next));
    if (chn_fq_row != ROW_W'(push_row[push_next]) || chn_fq_t != T_W'(push_t[push_next]))
      fail($sformatf(
           "push %0d row %0d t %0d, expected row %0d t %0d",
           push_next,
           chn_fq_row,
           chn_fq_t,
           push_row[push_next],
           push_t[push_next]
           ));
    if (chn_fq_count != LCNT_W'(push_count[push_next]))
      fail($sformatf(
           "push %0d count %0d, expected %0d", push_next, chn_fq_count, push_count[push_next]));
    for (lane_count = 0; lane_count < push_count[push_next]; lane_count++) begin
      if (chn_fq_entries[lane_count*FE_W+:FE_W] != push_entries[push_next][lane_count*FE_W+:FE_W])
        fail($sformatf(
             "push %0d entry %0d is %h, expected %h",
             push_next,
             lane_count,
             chn_fq_entries[lane_count*FE_W+:FE_W],
             push_entries[push_next][lane_count*FE_W+:FE_W]
             ));
    end
    push_next++;
  endtask

  task automatic check_verdict();
    if (vrd_next >= vrd_total) begin
      fail("verdict not expected");
      return;
    end
    checks++;
    if (cycle != vrd_cycle[vrd_next])
      fail($sformatf("verdict %0d at cycle %0d, expected %0d", vrd_next, cycle, vrd_cycle[vrd_next]
           ));
    if (cycle > vrd_deadline[vrd_next]) fail($sformatf("verdict %0d after its deadline", vrd_next));
    if (chn_vrd_seq != SEQ_W'(vrd_seq[vrd_next]) || chn_vrd_ok != 1'(vrd_ok[vrd_next]))
      fail($sformatf(
           "verdict seq %0d ok %0d, expected seq %0d ok %0d",
           chn_vrd_seq,
           chn_vrd_ok,
           vrd_seq[vrd_next],
           vrd_ok[vrd_next]
           ));
    vrd_next++;
  endtask

  task automatic check_row();
    if (row_next >= row_total) begin
      fail("error row not expected");
      return;
    end
    checks++;
    if (cycle != row_cycle[row_next])
      fail($sformatf(
           "error row %0d at cycle %0d, expected %0d", row_next, cycle, row_cycle[row_next]));
    if (cycle > row_deadline[row_next])
      fail($sformatf(
           "error row %0d at cycle %0d after its deadline %0d",
           row_next,
           cycle,
           row_deadline[row_next]
           ));
    if (row_deadline[row_next] - cycle < worst_row_slack)
      worst_row_slack = row_deadline[row_next] - cycle;
    if (row_deadline[row_next] - cycle <= TIGHT_SLACK)
      $display(
          "tight error row: beat %0d written at V+%0d, deadline V+%0d",
          row_beat[row_next],
          cycle - row_start[row_next],
          row_deadline[row_next] - row_start[row_next]
      );
    if (fny_err_row != ROW_W'(row_index[row_next]))
      fail($sformatf(
           "error row %0d index %0d, expected %0d", row_next, fny_err_row, row_index[row_next]));
    if (fny_err_data != row_data[row_next])
      fail($sformatf(
           "error row %0d data\n  got %h\n  exp %h", row_next, fny_err_data, row_data[row_next]));
    row_next++;
  endtask

  task automatic check_occupancy();
    checks++;
    if (u_forney.fq_count_q != occ_queue[occ_next] || u_forney.gth_used_q != occ_gather[occ_next])
      fail($sformatf(
           "Forney queue %0d and gather rows %0d, expected %0d and %0d",
           u_forney.fq_count_q,
           u_forney.gth_used_q,
           occ_queue[occ_next],
           occ_gather[occ_next]
           ));
    occ_next++;
  endtask

  // Anything expected before this cycle and not seen is missing
  task automatic check_missing();
    if (push_next < push_total && push_cycle[push_next] < cycle) begin
      fail($sformatf("push %0d missing", push_next));
      push_next++;
    end
    if (vrd_next < vrd_total && vrd_cycle[vrd_next] < cycle) begin
      fail($sformatf("verdict %0d missing", vrd_next));
      vrd_next++;
    end
    if (row_next < row_total && row_cycle[row_next] < cycle) begin
      fail($sformatf("error row %0d missing", row_next));
      row_next++;
    end
  endtask

  // Inputs for the coming cycle
  task automatic drive_cycle(input integer next);
    syn_rec_valid <= 1'b0;
    syn_rec_desc  <= {WD_W{1'b0}};
    while (ev_next < ev_count && ev_cycle[ev_next] == next && ev_kind[ev_next] == KIND_RECORD) begin
      syn_rec_valid <= 1'b1;
      syn_rec_desc  <= ev_desc[ev_next];
      ev_next++;
    end
    ing_ts_now <= TS_W'(next);
  endtask

  always #1 clk = !clk;

  always @(posedge clk) begin
    if (running) begin
      failures_before = failures;
      check_missing();
      if (u_chien.sch_count_q > peak_schedule) peak_schedule = u_chien.sch_count_q;
      if (u_forney.fq_count_q > peak_queue) peak_queue = u_forney.fq_count_q;
      if (u_forney.gth_used_q > peak_gather) peak_gather = u_forney.gth_used_q;
      if (chn_fq_push) check_push();
      if (chn_vrd_valid) check_verdict();
      if (fny_err_wr) check_row();
      if (occ_next < occ_total && occ_cycle[occ_next] == cycle) check_occupancy();
      if (failures != failures_before) failed_checks++;

      if (chn_lb_rd_en) begin
        slv_lb_rd_data <= lb_entry[chn_lb_rd_slot];
        slv_lb_rd_written <= lb_written[chn_lb_rd_slot];
        lb_written[chn_lb_rd_slot] <= 1'b0;
      end else begin
        slv_lb_rd_written <= 1'($urandom);
      end

      // Slot writes of this cycle are seen from the next one
      while (ev_next < ev_count && ev_cycle[ev_next] == cycle && ev_kind[ev_next] == KIND_SLOT) begin
        lb_entry[ev_slot[ev_next]]   <= ev_entry[ev_next];
        lb_written[ev_slot[ev_next]] <= 1'b1;
        ev_next++;
      end
      if (ev_next < ev_count && ev_cycle[ev_next] <= cycle) $fatal(1, "event order broken");

      // Reset in traffic, asserted for whole cycles
      if (reset_length != 0 && cycle + 1 == reset_cycle) rst_n <= 1'b0;
      if (reset_length != 0 && cycle + 1 == reset_cycle + reset_length) rst_n <= 1'b1;

      drive_cycle(cycle + 1);
      cycle <= cycle + 1;
    end
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = ".";
    load_events();
    load_expected();
    for (index = 0; index < SLOTS; index++) lb_written[index] = 1'b0;
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    ev_next = 0;
    push_next = 0;
    vrd_next = 0;
    row_next = 0;
    occ_next = 0;
    failures = 0;
    checks = 0;
    failed_checks = 0;
    worst_row_slack = 1 << 30;
    peak_schedule = 0;
    peak_queue = 0;
    peak_gather = 0;
    last_cycle = ev_cycle[ev_count-1] + LATENCY + B_MAX + 8;
    syn_rec_valid = 1'b0;
    syn_rec_desc = {WD_W{1'b0}};
    slv_lb_rd_data = {LB_W{1'b0}};
    slv_lb_rd_written = 1'b0;
    ing_ts_now = {TS_W{1'b0}};
    running = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    wait (cycle == last_cycle);
    @(negedge clk);
    if (push_next != push_total || vrd_next != vrd_total || row_next != row_total ||
        occ_next != occ_total)
      fail($sformatf(
           "seen %0d/%0d pushes, %0d/%0d verdicts, %0d/%0d rows, %0d/%0d occupancies",
           push_next,
           push_total,
           vrd_next,
           vrd_total,
           row_next,
           row_total,
           occ_next,
           occ_total
           ));
    if (checks == 0) fail("nothing checked");
    $display("tb_chien: %0d verdicts, %0d pushes, %0d error rows, least row slack %0d", vrd_total,
             push_total, row_total, worst_row_slack);
    $display("tb_chien: peak occupancy: schedule %0d, Forney queue %0d, gather rows %0d",
             peak_schedule, peak_queue, peak_gather);
    if (reset_length != 0)
      $display("tb_chien: reset in cycles %0d to %0d", reset_cycle, reset_cycle + reset_length - 1);
    if (failures != 0) begin
      $display("tb_chien: %0d passed, %0d failed", checks - failed_checks, failures);
      $fatal(1, "tb_chien: %0d mismatches", failures);
    end
    $display("tb_chien: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule
