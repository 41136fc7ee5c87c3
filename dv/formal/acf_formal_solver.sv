// Proof harness for the key-equation solver at the formal size
module acf_formal_solver #(
    parameter integer SYM_W = 4,
    parameter integer LANES = 4,
    parameter integer T_MAX = 2,
    parameter integer N_MAX = 15,
    parameter integer FIELD_POLY = 'h13,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1
) (
    clk,
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_eras,
    syn_rec_syn,
    chn_lb_rd_en,
    chn_lb_rd_slot,
    tag_slot_init
);

  `include "acf_defs.vh"

  localparam integer ENGINES = 2;
  localparam integer SQ_PTR_W = acf_clog2(SQ_DEPTH);
  localparam integer SQ_CNT_W = acf_clog2(SQ_DEPTH + 1);
  localparam integer GAP_W = BEAT_W + 1;
  localparam integer AGE_W = 8;
  localparam [SQ_CNT_W-1:0] SQ_FULL = SQ_DEPTH;
  localparam [GAP_W-1:0] GAP_IDLE = B_MAX;

  // Words a slot can fall behind the issue pointer while it is still held
  localparam integer FLIGHT = 6;

  input logic clk;
  input logic syn_rec_valid;
  input logic [WD_W-1:0] syn_rec_desc;
  input logic [NSYN*SYM_W-1:0] syn_rec_eras;
  input logic [NSYN*SYM_W-1:0] syn_rec_syn;
  input logic chn_lb_rd_en;
  input logic [SLOT_W-1:0] chn_lb_rd_slot;
  input logic [SLOT_W-1:0] tag_slot_init;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic [LB_W-1:0] slv_lb_rd_data;
  logic slv_lb_rd_written;

  acf_solver #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY),
      .FCR(FCR),
      .ERASURE_EN(ERASURE_EN),
      .ENCODER_EN(ENCODER_EN),
      .DETECT_EN(DETECT_EN),
      .HISTOGRAM_EN(HISTOGRAM_EN)
  ) u_solver (
      .clk(clk),
      .rst_n(rst_n),
      .syn_rec_valid(syn_rec_valid),
      .syn_rec_desc(syn_rec_desc),
      .syn_rec_eras(syn_rec_eras),
      .syn_rec_syn(syn_rec_syn),
      .chn_lb_rd_en(chn_lb_rd_en),
      .chn_lb_rd_slot(chn_lb_rd_slot),
      .slv_lb_rd_data(slv_lb_rd_data),
      .slv_lb_rd_written(slv_lb_rd_written)
  );

  // Record fields
  logic rec_iter;
  logic [N_W-1:0] rec_n;
  logic [T_W-1:0] rec_t;
  logic [T_W-1:0] rec_lim;
  logic [F_W-1:0] rec_f;
  logic [BEAT_W-1:0] rec_b;
  logic [SLOT_W-1:0] rec_slot;
  logic [SEQ_W-1:0] rec_seq;

  assign rec_iter = syn_rec_valid && syn_rec_desc[WD_ITER];
  assign rec_n = syn_rec_desc[WD_N+:N_W];
  assign rec_t = syn_rec_desc[WD_T+:T_W];
  assign rec_lim = syn_rec_desc[WD_LIM+:T_W];
  assign rec_f = syn_rec_desc[WD_F+:F_W];
  assign rec_b = syn_rec_desc[WD_B+:BEAT_W];
  assign rec_slot = syn_rec_desc[WD_SLOT+:SLOT_W];
  assign rec_seq = syn_rec_desc[WD_SEQ+:SEQ_W];

  // Numbering and spacing of records
  logic [SEQ_W-1:0] seq_next;
  logic [SLOT_W-1:0] slot_next;
  logic [GAP_W-1:0] iter_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next <= '0;
      slot_next <= '0;
      iter_gap <= GAP_IDLE;
    end else begin
      if (syn_rec_valid) seq_next <= seq_next + 1'b1;
      if (rec_iter) slot_next <= slot_next + 1'b1;
      if (rec_iter) iter_gap <= 1;
      else if (iter_gap < GAP_IDLE) iter_gap <= iter_gap + 1'b1;
    end
  end

  // Record protocol of the syndrome unit
  always @* begin
    if (!rst_n) assume (!syn_rec_valid);
    if (syn_rec_valid) assume (rec_seq == seq_next);
    if (rec_iter) begin
      assume (rec_t >= 1 && rec_t <= T_MAX);
      assume (rec_lim <= rec_t);
      assume (rec_f <= 2 * rec_t);
      assume (rec_n <= N_MAX && rec_n > LANES * rec_t);
      assume (rec_n > LANES * (rec_b - 1) && rec_n <= LANES * rec_b);
      assume (!syn_rec_desc[WD_CUT] && !syn_rec_desc[WD_DET]);
      assume (rec_slot == slot_next);
      assume (iter_gap >= rec_b);
    end
  end

  // Solver internals
  logic [ENGINES-1:0] eng_load;
  logic [ENGINES-1:0] eng_busy;
  logic [ENGINES-1:0] eng_done;
  logic [ENGINES-1:0] eng_release;
  logic [SLOT_W-1:0] eng_slot[0:ENGINES-1];
  logic [L_W-1:0] eng_left[0:ENGINES-1];
  logic q_push;
  logic q_pop;
  logic [SQ_CNT_W-1:0] q_count;
  logic [SQ_PTR_W-1:0] q_rd_ptr;
  logic [SQ_PTR_W-1:0] q_wr_ptr;
  logic [SLOT_W-1:0] q_head_slot;
  logic [SLOT_W-1:0] q_mem_slot;
  logic [SLOT_W-1:0] issue_slot;
  logic wr_en;
  logic [SLOT_W-1:0] wr_slot;

  assign eng_load = u_solver.slv_eng_load;
  assign eng_busy = u_solver.slv_eng_busy;
  assign eng_done = u_solver.slv_eng_done;
  assign eng_release = u_solver.slv_eng_release;
  assign eng_slot[0] = u_solver.slv_eng_slot_q[0];
  assign eng_slot[1] = u_solver.slv_eng_slot_q[1];
  assign eng_left[0] = u_solver.g_eng[0].u_ribm.rbm_left_q;
  assign eng_left[1] = u_solver.g_eng[1].u_ribm.rbm_left_q;
  assign q_push = u_solver.slv_q_push;
  assign q_pop = u_solver.slv_q_pop;
  assign q_count = u_solver.slv_q_count_q;
  assign q_rd_ptr = u_solver.slv_q_rd_ptr_q;
  assign q_wr_ptr = u_solver.slv_q_wr_ptr_q;
  assign q_head_slot = u_solver.slv_q_head[u_solver.QR_SLOT+:SLOT_W];
  assign q_mem_slot = u_solver.u_queue_ram.g_flops.mem[q_rd_ptr][u_solver.QR_SLOT+:SLOT_W];
  assign issue_slot = u_solver.slv_issue_rec[u_solver.QR_SLOT+:SLOT_W];
  assign wr_en = u_solver.slv_wr_en_s1;
  assign wr_slot = u_solver.slv_wr_slot_s1;

  // Issued and written words
  logic [SLOT_W-1:0] issue_next;
  logic [SLOT_W-1:0] waiting;
  logic [SLOTS-1:0] pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_next <= '0;
      waiting <= '0;
      pending <= '0;
    end else begin
      if (|eng_load) issue_next <= issue_next + 1'b1;
      waiting <= waiting + rec_iter - (|eng_load);
      pending <= (pending | (rec_iter ? SLOTS'(1) << rec_slot : '0)) &
          ~(wr_en ? SLOTS'(1) << wr_slot : '0);
    end
  end

  // One slot followed from arrival to write, picked freely
  logic [SLOT_W-1:0] tag_slot;
  logic [BEAT_W-1:0] tag_beats;
  logic [AGE_W-1:0] tag_age;

  always @(posedge clk) begin
    if (!rst_n) tag_slot <= tag_slot_init;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_age <= '0;
      tag_beats <= '0;
    end else if (rec_iter && rec_slot == tag_slot) begin
      tag_age <= 1;
      tag_beats <= rec_b;
    end else if (pending[tag_slot] && tag_age != '1) begin
      tag_age <= tag_age + 1'b1;
    end
  end

  // Engine ownership
  always @* begin
    if (rst_n) begin
      assert (!eng_load[0] || !eng_busy[0] || eng_release[0]);
      assert (!eng_load[1] || !eng_busy[1] || eng_release[1]);
      assert (!eng_release[0] || eng_done[0]);
      assert (!eng_release[1] || eng_done[1]);
      assert (!(eng_load[0] && eng_load[1]));
    end
  end

  // Input queue
  always @* begin
    if (rst_n) begin
      assert (q_count <= SQ_FULL);
      assert (!q_push || q_pop || q_count < SQ_FULL);
      assert (!q_pop || q_count != '0);
    end
  end

  // Issue in arrival order, never ahead of arrival
  always @* begin
    if (rst_n) begin
      assert (!(|eng_load) || issue_slot == issue_next);
      assert (!(|eng_load) || waiting != '0 || rec_iter);
    end
  end

  // Every iterated word written once, before its Chien read at V + K_CHIEN.
  // The record arrives at V + B - 1 + SYN_DELAY.
  always @* begin
    if (rst_n) begin
      assert (!wr_en || pending[wr_slot]);
      assert (!rec_iter || !pending[rec_slot]);
      assert (!pending[tag_slot] || tag_age <= K_CHIEN - SYN_DELAY - tag_beats);
    end
  end

  // Invariants that make the above inductive
  logic [SLOT_W-1:0] eng_behind[0:ENGINES-1];
  logic [SLOT_W-1:0] wr_behind;
  logic [SLOTS-1:0] held;

  assign eng_behind[0] = issue_next - eng_slot[0];
  assign eng_behind[1] = issue_next - eng_slot[1];
  assign wr_behind = issue_next - wr_slot;
  assign held = (q_count != '0 ? SLOTS'(1) << issue_next : '0) |
      (eng_busy[0] ? SLOTS'(1) << eng_slot[0] : '0) |
      (eng_busy[1] ? SLOTS'(1) << eng_slot[1] : '0) |
      (wr_en ? SLOTS'(1) << wr_slot : '0);

  always @* begin
    if (rst_n) begin
      assert (SLOT_W'(q_count) == waiting);
      assert (slot_next == issue_next + waiting);
      assert (q_count <= 1);
      assert (q_count == '0 || eng_busy == 2'b11);
      assert (q_wr_ptr == q_rd_ptr + SQ_PTR_W'(q_count));
      assert (q_count == '0 || q_head_slot == issue_next);
      assert (q_count == '0 || q_mem_slot == issue_next);
      assert (!eng_done[0] || eng_busy[0]);
      assert (!eng_done[1] || eng_busy[1]);
      assert (!eng_busy[0] || eng_behind[0] >= 1 && eng_behind[0] <= FLIGHT);
      assert (!eng_busy[1] || eng_behind[1] >= 1 && eng_behind[1] <= FLIGHT);
      assert (!wr_en || wr_behind >= 1 && wr_behind <= FLIGHT);
      assert (eng_busy != 2'b11 || eng_slot[0] != eng_slot[1]);
      assert (!eng_busy[0] || (eng_done[0] ? eng_left[0] == '0 : eng_left[0] >= 1 && eng_left[0] <= NSYN));
      assert (!eng_busy[1] || (eng_done[1] ? eng_left[1] == '0 : eng_left[1] >= 1 && eng_left[1] <= NSYN));
      assert (!wr_en || !eng_busy[0] || wr_slot != eng_slot[0]);
      assert (!wr_en || !eng_busy[1] || wr_slot != eng_slot[1]);
      assert (!wr_en || q_count == '0 || wr_slot != issue_next);
      assert (pending == held);
    end
  end

  // Reachability of the interesting cases
  always @* begin
    if (rst_n) begin
      cover (q_count == 1);
      cover (eng_done == 2'b11);
      cover (eng_load[1] && eng_release[1]);
      cover (wr_en && wr_slot == tag_slot && tag_age == 6);
      cover (wr_en && wr_slot == 3);
    end
  end

endmodule
