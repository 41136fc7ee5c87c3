// Chien search. Iterated words wait in a schedule until V + K_CHIEN, when we
// read their locator slot, scale the locator and evaluator once for the code
// and then step them by alpha^(j*LANES) to evaluate one beat per cycle. Roots
// on valid lanes are compacted and pushed to the Forney queue with their
// degree, H(X^-1) and Lambda_odd(X^-1), and the root count gives the verdict.
module acf_chien #(
    parameter integer SYM_W = 10,
    parameter integer LANES = 32,
    parameter integer T_MAX = 15,
    parameter integer N_MAX = 544,
    parameter integer FIELD_POLY = 'h409,
    parameter integer FCR = 0,
    parameter integer ERASURE_EN = 1,
    parameter integer ENCODER_EN = 1,
    parameter integer DETECT_EN = 1,
    parameter integer HISTOGRAM_EN = 1
) (
    clk,
    rst_n,
    ing_ts_now,
    syn_rec_valid,
    syn_rec_desc,
    chn_lb_rd_en,
    chn_lb_rd_slot,
    slv_lb_rd_data,
    slv_lb_rd_written,
    chn_fq_push,
    chn_fq_row,
    chn_fq_t,
    chn_fq_count,
    chn_fq_entries,
    chn_vrd_valid,
    chn_vrd_seq,
    chn_vrd_ok
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] ing_ts_now;

  // Word records
  input wire syn_rec_valid;
  input wire [WD_W-1:0] syn_rec_desc;

  // Locator buffer read
  output wire chn_lb_rd_en;
  output wire [SLOT_W-1:0] chn_lb_rd_slot;
  input wire [LB_W-1:0] slv_lb_rd_data;
  input wire slv_lb_rd_written;

  // Forney queue push
  output wire chn_fq_push;
  output wire [ROW_W-1:0] chn_fq_row;
  output wire [T_W-1:0] chn_fq_t;
  output wire [LCNT_W-1:0] chn_fq_count;
  output wire [LANES*FE_W-1:0] chn_fq_entries;

  // Word verdict
  output wire chn_vrd_valid;
  output wire [SEQ_W-1:0] chn_vrd_seq;
  output wire chn_vrd_ok;

  // Schedule record
  localparam integer SR_SEQ = 0;
  localparam integer SR_DUE = SR_SEQ + SEQ_W;
  localparam integer SR_K = SR_DUE + TS_W;
  localparam integer SR_ROW = SR_K + BEAT_W;
  localparam integer SR_N = SR_ROW + ROW_W;
  localparam integer SR_T = SR_N + N_W;
  localparam integer SR_B = SR_T + T_W;
  localparam integer SR_PAD = SR_B + BEAT_W;
  localparam integer SR_SLOT = SR_PAD + LANE_W;
  localparam integer SR_W = SR_SLOT + SLOT_W;

  localparam integer SCH_AW = 6;
  localparam integer SCH_DEPTH = 1 << SCH_AW;
  localparam integer BEAT_CODES = 1 << BEAT_W;
  localparam integer PAD_CODES = 1 << LANE_W;
  localparam integer LAM_W = (NSYN + 1) * SYM_W;
  localparam integer OMG_W = NSYN * SYM_W;
  localparam [TS_W-1:0] CHIEN_OFFSET = K_CHIEN[TS_W-1:0];
  localparam [N_W-1:0] LANES_DEG = LANES[N_W-1:0];
  localparam [BEAT_W-1:0] ONE_BEAT = 1;

  // Schedule FIFO
  wire sch_push;
  wire sch_pop;
  wire [SR_W-1:0] sch_wr_rec;
  wire [SR_W-1:0] sch_head;
  wire [SCH_AW-1:0] sch_rd_addr;
  reg [SCH_AW-1:0] sch_wr_ptr_q;
  reg [SCH_AW-1:0] sch_rd_ptr_q;
  reg [SCH_AW:0] sch_count_q;
  reg sch_head_valid_q;

  assign sch_push = syn_rec_valid && syn_rec_desc[WD_ITER];

  assign sch_wr_rec[SR_SEQ+:SEQ_W] = syn_rec_desc[WD_SEQ+:SEQ_W];
  assign sch_wr_rec[SR_DUE+:TS_W] = syn_rec_desc[WD_VTS+:TS_W] + CHIEN_OFFSET;
  assign sch_wr_rec[SR_K+:BEAT_W] = syn_rec_desc[WD_K+:BEAT_W];
  assign sch_wr_rec[SR_ROW+:ROW_W] = syn_rec_desc[WD_ROW+:ROW_W];
  assign sch_wr_rec[SR_N+:N_W] = syn_rec_desc[WD_N+:N_W];
  assign sch_wr_rec[SR_T+:T_W] = syn_rec_desc[WD_T+:T_W];
  assign sch_wr_rec[SR_B+:BEAT_W] = syn_rec_desc[WD_B+:BEAT_W];
  assign sch_wr_rec[SR_PAD+:LANE_W] = syn_rec_desc[WD_PAD+:LANE_W];
  assign sch_wr_rec[SR_SLOT+:SLOT_W] = syn_rec_desc[WD_SLOT+:SLOT_W];

  assign sch_pop = sch_head_valid_q && (ing_ts_now == sch_head[SR_DUE+:TS_W]);
  assign sch_rd_addr = sch_rd_ptr_q + {{(SCH_AW - 1) {1'b0}}, sch_pop};

  // The RAM is read every cycle at the next head. An entry written in the
  // same cycle reads back stale, so the head is only trusted when it was
  // already in the FIFO before this cycle's write.
  acf_ram_1r1w #(
      .WIDTH (SR_W),
      .DEPTH (SCH_DEPTH),
      .ADDR_W(SCH_AW)
  ) u_schedule (
      .clk(clk),
      .wr_en(sch_push),
      .wr_addr(sch_wr_ptr_q),
      .wr_data(sch_wr_rec),
      .rd_en(1'b1),
      .rd_addr(sch_rd_addr),
      .rd_data(sch_head)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_wr_ptr_q <= {SCH_AW{1'b0}};
      sch_rd_ptr_q <= {SCH_AW{1'b0}};
      sch_count_q <= {(SCH_AW + 1) {1'b0}};
      sch_head_valid_q <= 1'b0;
    end else begin
      sch_wr_ptr_q <= sch_wr_ptr_q + {{(SCH_AW - 1) {1'b0}}, sch_push};
      sch_rd_ptr_q <= sch_rd_addr;
      sch_count_q <= sch_count_q + {{SCH_AW{1'b0}}, sch_push} - {{SCH_AW{1'b0}}, sch_pop};
      sch_head_valid_q <= (sch_count_q - {{SCH_AW{1'b0}}, sch_pop}) != {(SCH_AW + 1) {1'b0}};
    end
  end

  assign chn_lb_rd_en   = sch_pop;
  assign chn_lb_rd_slot = sch_head[SR_SLOT+:SLOT_W];

  // Code scaling constants
  // The locator is evaluated at X^-1 = alpha^(p - (n - 1)), so coefficient j
  // is scaled by alpha^(-j*(n - 1)). With n - 1 = LANES*B - pad - 1 that is a
  // beat-count table times a pad table, multiplied in the read cycle.
  wire [LAM_W-1:0] ld_scale;

  genvar gj;
  genvar gc;
  generate
    for (gj = 0; gj <= NSYN; gj = gj + 1) begin : g_scale
      wire [SYM_W-1:0] beat_table[0:BEAT_CODES-1];
      wire [SYM_W-1:0] pad_table [ 0:PAD_CODES-1];
      for (gc = 0; gc < BEAT_CODES; gc = gc + 1) begin : g_beat
        localparam [SYM_W-1:0] BEAT_FACTOR = gf_alpha_pow(-gj * LANES * gc);
        assign beat_table[gc] = BEAT_FACTOR;
      end
      for (gc = 0; gc < PAD_CODES; gc = gc + 1) begin : g_pad
        localparam [SYM_W-1:0] PAD_FACTOR = gf_alpha_pow(gj * (gc + 1));
        assign pad_table[gc] = PAD_FACTOR;
      end
      assign ld_scale[gj*SYM_W+:SYM_W] = gf_mul(
          beat_table[sch_head[SR_B+:BEAT_W]], pad_table[sch_head[SR_PAD+:LANE_W]]
      );
    end
  endgenerate

  // Read stage
  reg ld_valid_q;
  reg [LAM_W-1:0] ld_scale_q;
  reg [SEQ_W-1:0] ld_seq_q;
  reg [BEAT_W-1:0] ld_k_q;
  reg [ROW_W-1:0] ld_row_q;
  reg [N_W-1:0] ld_n_q;
  reg [T_W-1:0] ld_t_q;
  reg [BEAT_W-1:0] ld_b_q;
  reg [LANE_W-1:0] ld_pad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_q <= 1'b0;
    end else begin
      ld_valid_q <= sch_pop;
    end
  end

  always @(posedge clk) begin
    if (sch_pop) begin
      ld_scale_q <= ld_scale;
      ld_seq_q <= sch_head[SR_SEQ+:SEQ_W];
      ld_k_q <= sch_head[SR_K+:BEAT_W];
      ld_row_q <= sch_head[SR_ROW+:ROW_W];
      ld_n_q <= sch_head[SR_N+:N_W];
      ld_t_q <= sch_head[SR_T+:T_W];
      ld_b_q <= sch_head[SR_B+:BEAT_W];
      ld_pad_q <= sch_head[SR_PAD+:LANE_W];
    end
  end

  // Load and step coefficients
  wire [LAM_W-1:0] ld_lam;
  wire [OMG_W-1:0] ld_omg;
  wire [LAM_W-1:0] ev_lam_step;
  wire [OMG_W-1:0] ev_omg_step;
  reg  [LAM_W-1:0] ev_lam_q;
  reg  [OMG_W-1:0] ev_omg_q;

  generate
    for (gj = 0; gj <= NSYN; gj = gj + 1) begin : g_lam_coef
      localparam [SYM_W-1:0] STEP = gf_alpha_pow(gj * LANES);
      assign ld_lam[gj*SYM_W+:SYM_W] = gf_mul(
          slv_lb_rd_data[LB_LAM+gj*SYM_W+:SYM_W], ld_scale_q[gj*SYM_W+:SYM_W]
      );
      assign ev_lam_step[gj*SYM_W+:SYM_W] = gf_mul(ev_lam_q[gj*SYM_W+:SYM_W], STEP);
    end
    for (gj = 0; gj < NSYN; gj = gj + 1) begin : g_omg_coef
      localparam [SYM_W-1:0] STEP = gf_alpha_pow(gj * LANES);
      assign ld_omg[gj*SYM_W+:SYM_W] = gf_mul(
          slv_lb_rd_data[LB_OMG+gj*SYM_W+:SYM_W], ld_scale_q[gj*SYM_W+:SYM_W]
      );
      assign ev_omg_step[gj*SYM_W+:SYM_W] = gf_mul(ev_omg_q[gj*SYM_W+:SYM_W], STEP);
    end
  endgenerate

  // A zero locator would make every lane a root and flood the Forney queue,
  // so such a word is treated like one the solver marked bad.
  wire ld_good;
  assign ld_good = slv_lb_rd_written && slv_lb_rd_data[LB_OK] &&
      (slv_lb_rd_data[LB_LAM+:LAM_W] != {LAM_W{1'b0}});

  // Evaluation stage
  reg ev_active_q;
  reg [BEAT_W-1:0] ev_beat_q;
  reg [BEAT_W-1:0] ev_k_q;
  reg [BEAT_W-1:0] ev_b_q;
  reg [LANE_W-1:0] ev_pad_q;
  reg [ROW_W-1:0] ev_row_q;
  reg [N_W-1:0] ev_deg_q;
  reg [T_W-1:0] ev_t_q;
  reg [SEQ_W-1:0] ev_seq_q;
  reg [L_W-1:0] ev_len_q;
  reg ev_good_q;
  wire ev_last;

  assign ev_last = (ev_beat_q + ONE_BEAT) == ev_k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_active_q <= 1'b0;
      ev_beat_q   <= {BEAT_W{1'b0}};
    end else begin
      if (ld_valid_q) begin
        ev_active_q <= 1'b1;
        ev_beat_q   <= {BEAT_W{1'b0}};
      end else if (ev_active_q) begin
        ev_active_q <= !ev_last;
        ev_beat_q   <= ev_beat_q + ONE_BEAT;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_valid_q) begin
      ev_lam_q <= ld_lam;
      ev_omg_q <= ld_omg;
      ev_k_q <= ld_k_q;
      ev_b_q <= ld_b_q;
      ev_pad_q <= ld_pad_q;
      ev_row_q <= ld_row_q;
      ev_deg_q <= ld_n_q - 1'b1;
      ev_t_q <= ld_t_q;
      ev_seq_q <= ld_seq_q;
      ev_len_q <= slv_lb_rd_data[LB_LEN+:L_W];
      ev_good_q <= ld_good;
    end else if (ev_active_q) begin
      ev_lam_q <= ev_lam_step;
      ev_omg_q <= ev_omg_step;
      ev_row_q <= ev_row_q + 1'b1;
      ev_deg_q <= ev_deg_q - LANES_DEG;
    end
  end

  // Lane evaluation
  wire [LANES-1:0] ev_root;
  wire [LANES*FE_W-1:0] ev_entries;
  wire ev_code_end;

  assign ev_code_end = (ev_beat_q + ONE_BEAT) == ev_b_q;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE_ID = gl;
      localparam [N_W-1:0] LANE_DEG = gl;
      localparam integer LANE_ABOVE = LANES - gl;
      localparam [LANE_W:0] LANE_LIMIT = LANE_ABOVE[LANE_W:0];
      wire [SYM_W-1:0] lam_term[0:NSYN];
      wire [SYM_W-1:0] omg_term[0:NSYN-1];
      reg [SYM_W-1:0] lam_sum;
      reg [SYM_W-1:0] odd_sum;
      reg [SYM_W-1:0] omg_sum;
      wire lane_valid;
      integer term;

      for (gj = 0; gj <= NSYN; gj = gj + 1) begin : g_lam_term
        localparam [SYM_W-1:0] POWER = gf_alpha_pow(gj * gl);
        assign lam_term[gj] = gf_mul(ev_lam_q[gj*SYM_W+:SYM_W], POWER);
      end
      for (gj = 0; gj < NSYN; gj = gj + 1) begin : g_omg_term
        localparam [SYM_W-1:0] POWER = gf_alpha_pow(gj * gl);
        assign omg_term[gj] = gf_mul(ev_omg_q[gj*SYM_W+:SYM_W], POWER);
      end

      always @* begin
        lam_sum = {SYM_W{1'b0}};
        odd_sum = {SYM_W{1'b0}};
        omg_sum = {SYM_W{1'b0}};
        for (term = 1; term <= NSYN; term = term + 2) begin
          odd_sum = odd_sum ^ lam_term[term];
        end
        for (term = 0; term <= NSYN; term = term + 1) begin
          lam_sum = lam_sum ^ lam_term[term];
        end
        for (term = 0; term < NSYN; term = term + 1) begin
          omg_sum = omg_sum ^ omg_term[term];
        end
      end

      // Pad lanes sit at the top of the code's last beat
      assign lane_valid = !ev_code_end || ({1'b0, ev_pad_q} < LANE_LIMIT);
      assign ev_root[gl] = ev_good_q && lane_valid && (lam_sum == {SYM_W{1'b0}});

      assign ev_entries[gl*FE_W+FE_LANE+:LANE_W] = LANE_ID;
      assign ev_entries[gl*FE_W+FE_DEG+:N_W] = ev_deg_q - LANE_DEG;
      assign ev_entries[gl*FE_W+FE_OMG+:SYM_W] = omg_sum;
      assign ev_entries[gl*FE_W+FE_ODD+:SYM_W] = odd_sum;
    end
  endgenerate

  // Compaction stage
  reg cp_valid_q;
  reg cp_first_q;
  reg cp_last_q;
  reg [LANES-1:0] cp_root_q;
  reg [LANES*FE_W-1:0] cp_entries_q;
  reg [ROW_W-1:0] cp_row_q;
  reg [T_W-1:0] cp_t_q;
  reg [SEQ_W-1:0] cp_seq_q;
  reg [L_W-1:0] cp_len_q;
  reg cp_good_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_q <= 1'b0;
      cp_root_q  <= {LANES{1'b0}};
    end else begin
      cp_valid_q <= ev_active_q;
      cp_root_q  <= ev_active_q ? ev_root : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (ev_active_q) begin
      cp_first_q <= ev_beat_q == {BEAT_W{1'b0}};
      cp_last_q <= ev_last;
      cp_entries_q <= ev_entries;
      cp_row_q <= ev_row_q;
      cp_t_q <= ev_t_q;
      cp_seq_q <= ev_seq_q;
      cp_len_q <= ev_len_q;
      cp_good_q <= ev_good_q;
    end
  end

  // Slots past the count read zero and are never pushed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] cp_slot_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*FE_W-1:0] cp_slot_data;
  wire [LCNT_W-1:0] cp_count;

  acf_compact #(
      .IN_N(LANES),
      .OUT_N(LANES),
      .W(FE_W),
      .BASE_W(LANE_W),
      .CNT_W(LCNT_W)
  ) u_compact (
      .in_mask  (cp_root_q),
      .in_data  (cp_entries_q),
      .in_base  ({LANE_W{1'b0}}),
      .out_valid(cp_slot_valid),
      .out_data (cp_slot_data),
      .out_count(cp_count)
  );

  // Push
  reg fq_push_q;
  reg [ROW_W-1:0] fq_row_q;
  reg [T_W-1:0] fq_t_q;
  reg [LCNT_W-1:0] fq_count_q;
  reg [LANES*FE_W-1:0] fq_entries_q;
  reg fq_beat_q;
  reg fq_first_q;
  reg fq_last_q;
  reg [SEQ_W-1:0] fq_seq_q;
  reg [L_W-1:0] fq_len_q;
  reg fq_good_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_push_q <= 1'b0;
      fq_beat_q <= 1'b0;
    end else begin
      fq_push_q <= cp_valid_q && (cp_count != {LCNT_W{1'b0}});
      fq_beat_q <= cp_valid_q;
    end
  end

  always @(posedge clk) begin
    if (cp_valid_q) begin
      fq_row_q <= cp_row_q;
      fq_t_q <= cp_t_q;
      fq_count_q <= cp_count;
      fq_entries_q <= cp_slot_data;
      fq_first_q <= cp_first_q;
      fq_last_q <= cp_last_q;
      fq_seq_q <= cp_seq_q;
      fq_len_q <= cp_len_q;
      fq_good_q <= cp_good_q;
    end
  end

  assign chn_fq_push = fq_push_q;
  assign chn_fq_row = fq_row_q;
  assign chn_fq_t = fq_t_q;
  assign chn_fq_count = fq_count_q;
  assign chn_fq_entries = fq_entries_q;

  // Root count
  // Counted from the registered push count, a cycle behind the push, to
  // keep the compaction count off the adder path.
  reg [N_W-1:0] rc_total_q;
  reg rc_done_q;
  reg [SEQ_W-1:0] rc_seq_q;
  reg [L_W-1:0] rc_len_q;
  reg rc_good_q;
  wire [N_W-1:0] rc_base;

  assign rc_base = fq_first_q ? {N_W{1'b0}} : rc_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_done_q <= 1'b0;
    end else begin
      rc_done_q <= fq_beat_q && fq_last_q;
    end
  end

  always @(posedge clk) begin
    if (fq_beat_q) begin
      rc_total_q <= rc_base + {{(N_W - LCNT_W) {1'b0}}, fq_count_q};
      rc_seq_q   <= fq_seq_q;
      rc_len_q   <= fq_len_q;
      rc_good_q  <= fq_good_q;
    end
  end

  // Verdict
  reg vrd_valid_q;
  reg [SEQ_W-1:0] vrd_seq_q;
  reg vrd_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrd_valid_q <= 1'b0;
      vrd_ok_q <= 1'b0;
    end else begin
      vrd_valid_q <= rc_done_q;
      vrd_ok_q <= rc_done_q && rc_good_q && (rc_total_q == {{(N_W - L_W) {1'b0}}, rc_len_q});
    end
  end

  always @(posedge clk) begin
    if (rc_done_q) vrd_seq_q <= rc_seq_q;
  end

  assign chn_vrd_valid = vrd_valid_q;
  assign chn_vrd_seq   = vrd_seq_q;
  assign chn_vrd_ok    = vrd_ok_q;

endmodule
