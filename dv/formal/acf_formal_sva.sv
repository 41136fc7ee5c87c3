// Formal properties as concurrent assertions, for simulation at the formal size

// Solver: record protocol, engine ownership, queue bounds, issue order and writes
module acf_solver_sva #(
    parameter int SLOT_W = 6,
    parameter int SEQ_W = 7,
    parameter int BEAT_W = 5,
    parameter int T_W = 4,
    parameter int F_W = 5,
    parameter int N_W = 10,
    parameter int LANES = 32,
    parameter int T_MAX = 15,
    parameter int N_MAX = 544,
    parameter int SQ_DEPTH = 16,
    parameter int SQ_CNT_W = 5,
    parameter int DEADLINE = 62
) (
    input logic clk,
    input logic rst_n,
    input logic rec_valid,
    input logic rec_iter,
    input logic [SEQ_W-1:0] rec_seq,
    input logic [SLOT_W-1:0] rec_slot,
    input logic [N_W-1:0] rec_n,
    input logic [T_W-1:0] rec_t,
    input logic [T_W-1:0] rec_lim,
    input logic [F_W-1:0] rec_f,
    input logic [BEAT_W-1:0] rec_b,
    input logic [1:0] eng_load,
    input logic [1:0] eng_busy,
    input logic [1:0] eng_done,
    input logic [1:0] eng_release,
    input logic [SLOT_W-1:0] issue_slot,
    input logic q_push,
    input logic q_pop,
    input logic [SQ_CNT_W-1:0] q_count,
    input logic wr_en,
    input logic [SLOT_W-1:0] wr_slot
);

  localparam int SLOTS = 1 << SLOT_W;
  localparam int LONG_AGO = 1 << 16;

  logic [SEQ_W-1:0] seq_next;
  logic [SLOT_W-1:0] slot_next;
  logic [SLOT_W-1:0] issue_next;
  logic [SLOT_W-1:0] waiting;
  logic [SLOTS-1:0] pending;
  int unsigned iter_gap;
  int unsigned cycle;
  int unsigned due[SLOTS];
  logic late;
  int unsigned checks = 0;
  int unsigned failures = 0;

  // Held slots past their deadline
  always_comb begin
    late = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pending[slot] && cycle > due[slot]) late = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next <= '0;
      slot_next <= '0;
      issue_next <= '0;
      waiting <= '0;
      pending <= '0;
      iter_gap <= LONG_AGO;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (rec_valid) seq_next <= seq_next + 1'b1;
      if (rec_iter) begin
        slot_next <= slot_next + 1'b1;
        due[rec_slot] <= cycle + DEADLINE - rec_b;
      end
      iter_gap <= rec_iter ? 1 : (iter_gap < LONG_AGO ? iter_gap + 1 : LONG_AGO);
      if (|eng_load) issue_next <= issue_next + 1'b1;
      waiting <= waiting + rec_iter - (|eng_load);
      pending <= (pending | (rec_iter ? SLOTS'(1) << rec_slot : '0)) &
          ~(wr_en ? SLOTS'(1) << wr_slot : '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_en) checks <= checks + 1;
  end

  function automatic void report_failure(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // Record protocol that the solver proof assumes
  a_rec_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_seq == seq_next)
  else report_failure("a_rec_seq");
  a_rec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rec_iter |-> rec_slot == slot_next)
  else report_failure("a_rec_slot");
  a_rec_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rec_iter |-> iter_gap >= rec_b)
  else report_failure("a_rec_gap");
  a_rec_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_iter |-> rec_t >= 1 && rec_t <= T_MAX && rec_lim <= rec_t && rec_f <= 2 * rec_t)
  else report_failure("a_rec_code");
  a_rec_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_iter |-> rec_n <= N_MAX && rec_n > LANES * rec_t &&
      rec_n > LANES * (rec_b - 1) && rec_n <= LANES * rec_b)
  else report_failure("a_rec_shape");

  // Engine ownership
  for (genvar eng = 0; eng < 2; eng++) begin : g_eng
    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n) eng_load[eng] |-> !eng_busy[eng] || eng_release[eng])
    else report_failure("a_load_free");
    a_release_done :
    assert property (@(posedge clk) disable iff (!rst_n) eng_release[eng] |-> eng_done[eng])
    else report_failure("a_release_done");
  end

  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_load[0] && eng_load[1]))
  else report_failure("a_one_load");

  // Input queue
  a_q_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count <= SQ_CNT_W'(SQ_DEPTH))
  else report_failure("a_q_bound");
  a_q_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_push && !q_pop |-> q_count < SQ_CNT_W'(SQ_DEPTH))
  else report_failure("a_q_room");
  a_q_under :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> q_count != '0)
  else report_failure("a_q_under");

  // Issue order
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) |eng_load |-> issue_slot == issue_next)
  else report_failure("a_issue_order");
  a_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) |eng_load |-> waiting != '0 || rec_iter)
  else report_failure("a_issue_waiting");

  // One write per word, before its Chien read
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> pending[wr_slot])
  else report_failure("a_write_once");
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rec_iter |-> !pending[rec_slot])
  else report_failure("a_slot_free");
  a_write_due :
  assert property (@(posedge clk) disable iff (!rst_n) !late)
  else report_failure("a_write_due");

endmodule

bind acf_solver acf_solver_sva #(
    .SLOT_W(SLOT_W),
    .SEQ_W(SEQ_W),
    .BEAT_W(BEAT_W),
    .T_W(T_W),
    .F_W(F_W),
    .N_W(N_W),
    .LANES(LANES),
    .T_MAX(T_MAX),
    .N_MAX(N_MAX),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_CNT_W(SQ_CNT_W),
    .DEADLINE(K_CHIEN - SYN_DELAY)
) u_solver_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rec_valid(syn_rec_valid),
    .rec_iter(slv_in_iter),
    .rec_seq(syn_rec_desc[WD_SEQ+:SEQ_W]),
    .rec_slot(syn_rec_desc[WD_SLOT+:SLOT_W]),
    .rec_n(syn_rec_desc[WD_N+:N_W]),
    .rec_t(syn_rec_desc[WD_T+:T_W]),
    .rec_lim(syn_rec_desc[WD_LIM+:T_W]),
    .rec_f(syn_rec_desc[WD_F+:F_W]),
    .rec_b(syn_rec_desc[WD_B+:BEAT_W]),
    .eng_load(slv_eng_load),
    .eng_busy(slv_eng_busy),
    .eng_done(slv_eng_done),
    .eng_release(slv_eng_release),
    .issue_slot(slv_issue_rec[QR_SLOT+:SLOT_W]),
    .q_push(slv_q_push),
    .q_pop(slv_q_pop),
    .q_count(slv_q_count_q),
    .wr_en(slv_wr_en_s1),
    .wr_slot(slv_wr_slot_s1)
);
