// Solver invariants: engine ownership, queue bounds, issue and write order.
module acf_solver_chk #(
    parameter int SLOT_W = 6,
    parameter int SQ_DEPTH = 16,
    parameter int SQ_CNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic rec_iter,
    input logic [SLOT_W-1:0] rec_slot,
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

  final begin
    $display("acf_solver_chk: peak queue occupancy %0d of %0d, worst wait %0d cycles, %0d double finishes, %0d reads before write",
             peak_count, SQ_DEPTH, worst_wait, both_done, late_reads);
  end

endmodule

bind acf_solver acf_solver_chk #(
    .SLOT_W  (SLOT_W),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_CNT_W(SQ_CNT_W)
) u_solver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rec_iter(slv_in_iter),
    .rec_slot(syn_rec_desc[WD_SLOT+:SLOT_W]),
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
