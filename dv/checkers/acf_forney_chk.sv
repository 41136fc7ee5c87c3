// Forney unit invariants: queue and gather bounds, rows written once and in order.
module acf_forney_chk #(
    parameter int FQ_AW = 6,
    parameter int ROW_W = 7,
    parameter int LCNT_W = 6,
    parameter int GROUP_W = 3,
    parameter int FNY_LANES = 4,
    parameter int TAG_W = 3,
    parameter int GATHER_ROWS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic fq_push,
    input logic [ROW_W-1:0] fq_row,
    input logic [LCNT_W-1:0] fq_count,
    input logic [FQ_AW:0] queue_count,
    input logic [FNY_LANES-1:0] pick_take,
    input logic [GROUP_W-1:0] pick_count,
    input logic [TAG_W:0] gather_used,
    input logic gather_drain,
    input logic err_wr,
    input logic [ROW_W-1:0] err_row
);

  localparam int FQ_DEPTH = 1 << FQ_AW;

  // Queue bounds
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_push |-> int'(queue_count) - int'(pick_count) + int'(fq_count) <= FQ_DEPTH);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= (FQ_AW + 1)'(FQ_DEPTH));
  a_pick_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_take[FNY_LANES-1:1] & ~pick_take[FNY_LANES-2:0]) == '0);
  a_pick_available :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pick_count) <= int'(queue_count));
  a_pick_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count != '0 && gather_used < (TAG_W + 1)'(GATHER_ROWS) |-> pick_take[0]);

  // The timing analysis shows that no legal sequence fills every gather row,
  // so a pick that stops short of four entries or the queue count is a fault.
  a_pick_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pick_count) == ((int'(queue_count) < FNY_LANES) ? int'(queue_count) : FNY_LANES));

  // Gather slots
  a_gather_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gather_used <= (TAG_W + 1)'(GATHER_ROWS));
  a_gather_drain :
  assert property (@(posedge clk) disable iff (!rst_n) gather_drain |-> gather_used != '0);
  a_gather_write :
  assert property (@(posedge clk) disable iff (!rst_n) gather_drain |=> err_wr);

  // Every pushed row is written once, in push order
  logic [ROW_W-1:0] pending[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (err_wr) begin
        a_row_expected : assert (pending.size() != 0);
        if (pending.size() != 0) begin
          a_row_order : assert (err_row == pending[0]);
          void'(pending.pop_front());
        end
      end
      if (fq_push) pending.push_back(fq_row);
    end
  end

  c_queue_48 :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count >= 48);
  c_gather_15 :
  cover property (@(posedge clk) disable iff (!rst_n) int'(gather_used) >= GATHER_ROWS - 1);

  // Expected timing of replayed words (+forney_expect=FILE), counted from
  // the first push after reset
  string expect_file;
  int expect_queue[$];
  int expect_gather[$];
  int expect_push[$];
  int expect_write[$];
  bit started = 1'b0;
  int rel_cycle = 0;
  int next_push = 0;
  int next_write = 0;
  int timing_checks = 0;

  initial begin
    if ($value$plusargs("forney_expect=%s", expect_file)) begin
      int fd;
      string line;
      string kind;
      int first;
      int second;
      int third;
      fd = $fopen(expect_file, "r");
      if (fd == 0) $fatal(1, "acf_forney_chk: cannot open %s", expect_file);
      while ($fgets(
          line, fd
      )) begin
        if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
        if ($sscanf(line, "%s %d %d %d", kind, first, second, third) != 4)
          $fatal(1, "acf_forney_chk: cannot parse %s: %s", expect_file, line);
        if (kind == "row" && first == expect_push.size()) begin
          expect_push.push_back(second);
          expect_write.push_back(third);
        end else if (kind == "occupancy" && first == expect_queue.size()) begin
          expect_queue.push_back(second);
          expect_gather.push_back(third);
        end else begin
          $fatal(1, "acf_forney_chk: cannot parse %s: %s", expect_file, line);
        end
      end
      $fclose(fd);
      if (expect_push.size() == 0 || expect_queue.size() == 0)
        $fatal(1, "acf_forney_chk: no rows or occupancies in %s", expect_file);
    end
  end

  always @(posedge clk) begin
    if (rst_n && expect_push.size() != 0) begin
      if (fq_push) started = 1'b1;
      if (started) begin
        if (rel_cycle < expect_queue.size()) begin
          a_expect_occupancy :
          assert (int'(queue_count) == expect_queue[rel_cycle] &&
                  int'(gather_used) == expect_gather[rel_cycle])
          else
            $error(
                "Forney cycle %0d: queue %0d, gather %0d, expected %0d, %0d",
                rel_cycle,
                queue_count,
                gather_used,
                expect_queue[rel_cycle],
                expect_gather[rel_cycle]
            );
          timing_checks++;
        end
        if (fq_push) begin
          a_expect_push :
          assert (next_push < expect_push.size() && expect_push[next_push] == rel_cycle)
          else $error("Forney cycle %0d: push %0d not expected then", rel_cycle, next_push);
          next_push++;
        end
        if (err_wr) begin
          a_expect_write :
          assert (next_write < expect_write.size() && expect_write[next_write] == rel_cycle)
          else
            $error("Forney cycle %0d: row %0d written, not expected then", rel_cycle, next_write);
          next_write++;
          timing_checks++;
        end
        rel_cycle++;
      end
    end
  end

  final begin
    if (expect_push.size() != 0) begin
      if (next_push != expect_push.size() || next_write != expect_write.size() ||
          rel_cycle < expect_queue.size())
        $error(
            "acf_forney_chk: %0d of %0d pushes, %0d of %0d rows, %0d of %0d cycles seen",
            next_push,
            expect_push.size(),
            next_write,
            expect_write.size(),
            rel_cycle,
            expect_queue.size()
        );
      $display("acf_forney_chk: %0d timing checks against %s", timing_checks, expect_file);
    end
  end

  // Peak queue occupancy
  int peak_queue = 0;
  always @(posedge clk) if (rst_n && int'(queue_count) > peak_queue) peak_queue = int'(queue_count);

  final $display("acf_forney_chk: peak queue occupancy %0d of %0d", peak_queue, FQ_DEPTH);

endmodule

bind acf_forney acf_forney_chk #(
    .FQ_AW(FQ_AW),
    .ROW_W(ROW_W),
    .LCNT_W(LCNT_W),
    .GROUP_W(GROUP_W),
    .FNY_LANES(FNY_LANES),
    .TAG_W(TAG_W),
    .GATHER_ROWS(GATHER_ROWS)
) u_forney_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fq_push(chn_fq_push),
    .fq_row(chn_fq_row),
    .fq_count(chn_fq_count),
    .queue_count(fq_count_q),
    .pick_take(pick_take),
    .pick_count(pick_count),
    .gather_used(gth_used_q),
    .gather_drain(gth_drain),
    .err_wr(fny_err_wr),
    .err_row(fny_err_row)
);
