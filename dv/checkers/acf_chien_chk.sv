// Chien unit invariants: schedule bounds, locator deadline, one word at a time.
module acf_chien_chk #(
    parameter int SCH_AW = 6,
    parameter int LANES  = 32,
    parameter int LCNT_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic sch_push,
    input logic sch_pop,
    input logic [SCH_AW:0] sch_count,
    input logic lb_rd_en,
    input logic lb_written,
    input logic load,
    input logic eval_active,
    input logic eval_last,
    input logic beat_valid,
    input logic [LANES-1:0] beat_roots,
    input logic [LANES-1:0] slot_valid,
    input logic [LCNT_W-1:0] slot_count,
    input logic fq_push,
    input logic [LCNT_W-1:0] fq_count,
    input logic vrd_valid
);

  localparam int SCH_DEPTH = 1 << SCH_AW;

  logic beat_any;
  logic [LCNT_W-1:0] beat_count;
  logic [LANES-1:0] slot_mask;

  assign beat_any   = beat_roots != '0;
  assign beat_count = LCNT_W'($countones(beat_roots));
  assign slot_mask  = LANES'((64'd1 << slot_count) - 64'd1);

  // Schedule FIFO
  a_sched_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sch_push && !sch_pop |-> sch_count < (SCH_AW + 1)'(SCH_DEPTH));
  a_sched_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sch_count <= (SCH_AW + 1)'(SCH_DEPTH));
  a_sched_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pop |-> sch_count != '0);

  // The solver must have written the slot before V + K_CHIEN
  a_locator_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) lb_rd_en |=> lb_written);

  // A new word loads no earlier than the last beat of the previous one
  a_word_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !eval_active || eval_last);
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) lb_rd_en |=> !lb_rd_en);

  // Pushes carry the roots of exactly one evaluated beat
  a_push_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) fq_push |-> fq_count != '0 && fq_count <= LCNT_W'(LANES));
  a_push_count :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |=> fq_push == $past(beat_any));
  a_compact_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> slot_count == beat_count && slot_valid == slot_mask);
  a_push_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_valid |=> !fq_push);
  a_verdict_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) eval_active && eval_last |-> ##4 vrd_valid);

  // Peak of iterated words between their record and their Chien pass
  int peak_sched = 0;
  always @(posedge clk) if (rst_n && int'(sch_count) > peak_sched) peak_sched = int'(sch_count);

  final $display("acf_chien_chk: peak schedule (locator slots in use) %0d of %0d", peak_sched, SCH_DEPTH);

endmodule

bind acf_chien acf_chien_chk #(
    .SCH_AW(SCH_AW),
    .LANES (LANES),
    .LCNT_W(LCNT_W)
) u_chien_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_push(sch_push),
    .sch_pop(sch_pop),
    .sch_count(sch_count_q),
    .lb_rd_en(chn_lb_rd_en),
    .lb_written(slv_lb_rd_written),
    .load(ld_valid_q),
    .eval_active(ev_active_q),
    .eval_last(ev_last),
    .beat_valid(cp_valid_q),
    .beat_roots(cp_root_q),
    .slot_valid(cp_slot_valid),
    .slot_count(cp_count),
    .fq_push(chn_fq_push),
    .fq_count(chn_fq_count),
    .vrd_valid(chn_vrd_valid)
);
