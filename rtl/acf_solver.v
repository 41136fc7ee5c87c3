// Key-equation solver: iterated words queue in arrival order and issue to two
// riBM engines, the lower one first, with a bypass when the queue is empty.
// A finished engine is read out through one result stage into the locator
// buffer, the older word first when both finish together, and can take the
// next word in the cycle it is read out.
module acf_solver #(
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
    syn_rec_valid,
    syn_rec_desc,
    syn_rec_eras,
    syn_rec_syn,
    chn_lb_rd_en,
    chn_lb_rd_slot,
    slv_lb_rd_data,
    slv_lb_rd_written
);

  `include "acf_defs.vh"

  localparam integer ENGINES = 2;
  localparam integer SQ_PTR_W = acf_clog2(SQ_DEPTH);
  localparam integer SQ_CNT_W = acf_clog2(SQ_DEPTH + 1);
  localparam integer ERAS_W = (ERASURE_EN != 0) ? NSYN * SYM_W : 0;

  // Queue record
  localparam integer QR_T = 0;
  localparam integer QR_LIM = QR_T + T_W;
  localparam integer QR_F = QR_LIM + T_W;
  localparam integer QR_SLOT = QR_F + F_W;
  localparam integer QR_SYN = QR_SLOT + SLOT_W;
  localparam integer QR_ERAS = QR_SYN + NSYN * SYM_W;
  localparam integer QR_W = QR_ERAS + ERAS_W;

  localparam integer CMP_W = L_W + 2;
  localparam integer LEN_RANGE = 1 << L_W;

  input wire clk;
  input wire rst_n;

  // Word records
  input wire syn_rec_valid;
  input wire [WD_W-1:0] syn_rec_desc;
  input wire [NSYN*SYM_W-1:0] syn_rec_eras;
  input wire [NSYN*SYM_W-1:0] syn_rec_syn;

  // Locator buffer read
  input wire chn_lb_rd_en;
  input wire [SLOT_W-1:0] chn_lb_rd_slot;
  output wire [LB_W-1:0] slv_lb_rd_data;
  output wire slv_lb_rd_written;

  // Incoming record
  wire slv_in_iter;
  wire [F_W-1:0] slv_in_f;
  wire [QR_W-1:0] slv_in_rec;

  assign slv_in_iter = syn_rec_valid && syn_rec_desc[WD_ITER];
  assign slv_in_f = (ERASURE_EN != 0) ? syn_rec_desc[WD_F+:F_W] : {F_W{1'b0}};

  generate
    if (ERASURE_EN != 0) begin : g_rec_era
      assign slv_in_rec[QR_ERAS+:ERAS_W] = syn_rec_eras;
    end else begin : g_rec_no_era
      wire unused_erasures;

      assign unused_erasures = ^syn_rec_eras;
    end
  endgenerate

  assign slv_in_rec[QR_T+:T_W] = syn_rec_desc[WD_T+:T_W];
  assign slv_in_rec[QR_LIM+:T_W] = syn_rec_desc[WD_LIM+:T_W];
  assign slv_in_rec[QR_F+:F_W] = slv_in_f;
  assign slv_in_rec[QR_SLOT+:SLOT_W] = syn_rec_desc[WD_SLOT+:SLOT_W];
  assign slv_in_rec[QR_SYN+:NSYN*SYM_W] = syn_rec_syn;

  // Input queue
  reg [SQ_PTR_W-1:0] slv_q_rd_ptr_q;
  reg [SQ_PTR_W-1:0] slv_q_wr_ptr_q;
  reg [SQ_CNT_W-1:0] slv_q_count_q;

  wire slv_q_empty;
  wire [SQ_PTR_W-1:0] slv_q_rd_ptr_next;
  wire [QR_W-1:0] slv_q_ram_data;
  reg slv_q_fresh_q;
  reg [QR_W-1:0] slv_q_fresh_rec_q;
  wire [QR_W-1:0] slv_q_head;
  wire slv_q_push;
  wire slv_q_pop;
  wire slv_bypass;

  assign slv_q_empty = (slv_q_count_q == {SQ_CNT_W{1'b0}});

  // Engine state seen by the issue and write logic
  wire [ENGINES-1:0] slv_eng_busy;
  wire [ENGINES-1:0] slv_eng_done;
  wire [ENGINES-1:0] slv_eng_release;
  wire [ENGINES-1:0] slv_eng_free;
  wire [ENGINES-1:0] slv_eng_load;
  wire [(NSYN+1)*SYM_W-1:0] slv_eng_lam[0:ENGINES-1];
  wire [NSYN*SYM_W-1:0] slv_eng_omg[0:ENGINES-1];
  wire [L_W-1:0] slv_eng_len[0:ENGINES-1];
  reg [SLOT_W-1:0] slv_eng_slot_q[0:ENGINES-1];
  reg [T_W-1:0] slv_eng_lim_q[0:ENGINES-1];
  reg [F_W-1:0] slv_eng_f_q[0:ENGINES-1];
  reg slv_eng1_older_q;

  assign slv_eng_free = ~slv_eng_busy | slv_eng_release;

  // Issue. Only one engine is released per cycle and the queue fills only
  // while both engines are busy, so one issue per cycle is enough.
  wire slv_issue;
  wire [QR_W-1:0] slv_issue_rec;
  wire [SQ_CNT_W-1:0] slv_q_count_next;

  assign slv_issue = (|slv_eng_free) && (!slv_q_empty || slv_in_iter);
  assign slv_issue_rec = slv_q_empty ? slv_in_rec : slv_q_head;
  assign slv_eng_load[0] = slv_issue && slv_eng_free[0];
  assign slv_eng_load[1] = slv_issue && !slv_eng_free[0];

  // Queue pointers
  assign slv_bypass = slv_issue && slv_q_empty;
  assign slv_q_push = slv_in_iter && !slv_bypass;
  assign slv_q_pop = slv_issue && !slv_q_empty;
  assign slv_q_count_next = slv_q_count_q + {{(SQ_CNT_W - 1) {1'b0}}, slv_q_push} -
      {{(SQ_CNT_W - 1) {1'b0}}, slv_q_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q_rd_ptr_q <= {SQ_PTR_W{1'b0}};
      slv_q_wr_ptr_q <= {SQ_PTR_W{1'b0}};
      slv_q_count_q  <= {SQ_CNT_W{1'b0}};
    end else begin
      slv_q_rd_ptr_q <= slv_q_rd_ptr_next;
      slv_q_wr_ptr_q <= slv_q_wr_ptr_q + slv_q_push;
      slv_q_count_q  <= slv_q_count_next;
    end
  end

  // The next head is read every cycle. An entry written in the same cycle
  // reads back stale from the RAM, so it is taken from a copy instead.
  assign slv_q_rd_ptr_next = slv_q_rd_ptr_q + slv_q_pop;
  assign slv_q_head = slv_q_fresh_q ? slv_q_fresh_rec_q : slv_q_ram_data;

  acf_ram_1r1w #(
      .WIDTH (QR_W),
      .DEPTH (SQ_DEPTH),
      .ADDR_W(SQ_PTR_W)
  ) u_queue_ram (
      .clk(clk),
      .wr_en(slv_q_push),
      .wr_addr(slv_q_wr_ptr_q),
      .wr_data(slv_in_rec),
      .rd_en(!slv_q_empty || slv_in_iter),
      .rd_addr(slv_q_rd_ptr_next),
      .rd_data(slv_q_ram_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q_fresh_q <= 1'b0;
    end else begin
      slv_q_fresh_q <= slv_q_push && (slv_q_wr_ptr_q == slv_q_rd_ptr_next);
    end
  end

  always @(posedge clk) begin
    if (slv_q_push) slv_q_fresh_rec_q <= slv_in_rec;
  end

  // Engines
  genvar eng;
  generate
    for (eng = 0; eng < ENGINES; eng = eng + 1) begin : g_eng
      wire [NSYN*SYM_W-1:0] load_eras;

      if (ERASURE_EN != 0) begin : g_eras
        assign load_eras = slv_issue_rec[QR_ERAS+:ERAS_W];
      end else begin : g_no_eras
        assign load_eras = {NSYN * SYM_W{1'b0}};
      end

      acf_ribm #(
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
      ) u_ribm (
          .clk(clk),
          .rst_n(rst_n),
          .rbm_load(slv_eng_load[eng]),
          .rbm_load_t(slv_issue_rec[QR_T+:T_W]),
          .rbm_load_f(slv_issue_rec[QR_F+:F_W]),
          .rbm_load_syn(slv_issue_rec[QR_SYN+:NSYN*SYM_W]),
          .rbm_load_eras(load_eras),
          .rbm_release(slv_eng_release[eng]),
          .rbm_busy(slv_eng_busy[eng]),
          .rbm_done(slv_eng_done[eng]),
          .rbm_lam(slv_eng_lam[eng]),
          .rbm_omg(slv_eng_omg[eng]),
          .rbm_len(slv_eng_len[eng])
      );

      // Word tags, qualified by the engine busy flag
      always @(posedge clk) begin
        if (slv_eng_load[eng]) begin
          slv_eng_slot_q[eng] <= slv_issue_rec[QR_SLOT+:SLOT_W];
          slv_eng_lim_q[eng]  <= slv_issue_rec[QR_LIM+:T_W];
          slv_eng_f_q[eng]    <= slv_issue_rec[QR_F+:F_W];
        end
      end
    end
  endgenerate

  // Engine age
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_eng1_older_q <= 1'b0;
    end else if (slv_eng_load[0]) begin
      slv_eng1_older_q <= 1'b1;
    end else if (slv_eng_load[1]) begin
      slv_eng1_older_q <= 1'b0;
    end
  end

  // Result select, older first
  wire slv_sel;
  wire slv_res_valid;
  wire [(NSYN+1)*SYM_W-1:0] slv_res_lam;
  wire [NSYN*SYM_W-1:0] slv_res_omg;
  wire [L_W-1:0] slv_res_len;
  wire [T_W-1:0] slv_res_lim;
  wire [F_W-1:0] slv_res_f;
  wire [SLOT_W-1:0] slv_res_slot;

  assign slv_sel = slv_eng_done[1] && (!slv_eng_done[0] || slv_eng1_older_q);
  assign slv_eng_release[0] = slv_eng_done[0] && !slv_sel;
  assign slv_eng_release[1] = slv_eng_done[1] && slv_sel;
  assign slv_res_valid = |slv_eng_done;
  assign slv_res_lam = slv_eng_lam[slv_sel];
  assign slv_res_omg = slv_eng_omg[slv_sel];
  assign slv_res_len = slv_eng_len[slv_sel];
  assign slv_res_lim = slv_eng_lim_q[slv_sel];
  assign slv_res_f = slv_eng_f_q[slv_sel];
  assign slv_res_slot = slv_eng_slot_q[slv_sel];

  // Verdict: deg Lambda == L and 2L - F <= 2 LIM. Both vectors are padded
  // to 2^L_W entries so that every value of L indexes inside them.
  wire [LEN_RANGE-1:0] slv_res_nonzero;
  wire [LEN_RANGE-1:0] slv_res_zero_above;
  wire slv_res_deg_match;
  wire [CMP_W-1:0] slv_res_twice_len;
  wire [CMP_W-1:0] slv_res_budget;
  wire slv_res_ok;

  genvar coef;
  generate
    for (coef = 0; coef < LEN_RANGE; coef = coef + 1) begin : g_coef
      if (coef <= NSYN) begin : g_lam
        assign slv_res_nonzero[coef] = |slv_res_lam[coef*SYM_W+:SYM_W];
      end else begin : g_pad
        assign slv_res_nonzero[coef] = 1'b0;
      end

      if (coef == LEN_RANGE - 1) begin : g_top
        assign slv_res_zero_above[coef] = 1'b1;
      end else begin : g_below
        assign slv_res_zero_above[coef] = slv_res_zero_above[coef+1] && !slv_res_nonzero[coef+1];
      end
    end
  endgenerate

  assign slv_res_deg_match = slv_res_nonzero[slv_res_len] && slv_res_zero_above[slv_res_len];
  assign slv_res_twice_len = {{(CMP_W - L_W - 1) {1'b0}}, slv_res_len, 1'b0};
  assign slv_res_budget = {{(CMP_W - T_W - 1) {1'b0}}, slv_res_lim, 1'b0} + {{(CMP_W - F_W) {1'b0}}, slv_res_f};
  assign slv_res_ok = slv_res_deg_match && (slv_res_twice_len <= slv_res_budget);

  // Locator buffer write stage
  reg slv_wr_en_s1;
  reg [SLOT_W-1:0] slv_wr_slot_s1;
  reg [LB_W-1:0] slv_wr_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_wr_en_s1 <= 1'b0;
    end else begin
      slv_wr_en_s1 <= slv_res_valid;
    end
  end

  always @(posedge clk) begin
    if (slv_res_valid) begin
      slv_wr_slot_s1 <= slv_res_slot;
      slv_wr_data_s1[LB_LAM+:(NSYN+1)*SYM_W] <= slv_res_lam;
      slv_wr_data_s1[LB_OMG+:NSYN*SYM_W] <= slv_res_omg;
      slv_wr_data_s1[LB_LEN+:L_W] <= slv_res_len;
      slv_wr_data_s1[LB_OK] <= slv_res_ok;
    end
  end

  acf_ram_1r1w #(
      .WIDTH (LB_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_lb_ram (
      .clk(clk),
      .wr_en(slv_wr_en_s1),
      .wr_addr(slv_wr_slot_s1),
      .wr_data(slv_wr_data_s1),
      .rd_en(chn_lb_rd_en),
      .rd_addr(chn_lb_rd_slot),
      .rd_data(slv_lb_rd_data)
  );

  // Written flags. A read in the same cycle as the write of its slot sees
  // the old entry, so the clear wins and the slot reads as not written.
  reg [SLOTS-1:0] slv_written_q;
  reg slv_rd_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_written_q <= {SLOTS{1'b0}};
      slv_rd_written_q <= 1'b0;
    end else begin
      if (slv_wr_en_s1) slv_written_q[slv_wr_slot_s1] <= 1'b1;
      if (chn_lb_rd_en) slv_written_q[chn_lb_rd_slot] <= 1'b0;
      slv_rd_written_q <= chn_lb_rd_en && slv_written_q[chn_lb_rd_slot];
    end
  end

  assign slv_lb_rd_written = slv_rd_written_q;

endmodule
