// Forney unit. Rows of roots from the Chien unit are queued as single entries,
// and up to four entries leave the head each cycle, across row boundaries,
// into four lanes that form e = X^-(FCR+2t) * H / Lambda_odd in the log domain
// with one general multiply. Each row in flight owns one of sixteen gather slots,
// and the oldest slot is written out as an error row once its last value is in.
module acf_forney #(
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
    chn_fq_push,
    chn_fq_row,
    chn_fq_t,
    chn_fq_count,
    chn_fq_entries,
    fny_err_wr,
    fny_err_row,
    fny_err_data
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;

  // Forney queue push
  input wire chn_fq_push;
  input wire [ROW_W-1:0] chn_fq_row;
  input wire [T_W-1:0] chn_fq_t;
  input wire [LCNT_W-1:0] chn_fq_count;
  input wire [LANES*FE_W-1:0] chn_fq_entries;

  // Error rows
  output wire fny_err_wr;
  output wire [ROW_W-1:0] fny_err_row;
  output wire [DATA_W-1:0] fny_err_data;

  localparam integer FQ_AW = acf_clog2(FQ_DEPTH);
  localparam integer FNY_LANES = 4;
  localparam integer GROUP_W = acf_clog2(FNY_LANES + 1);
  localparam integer GATHER_ROWS = 16;
  localparam integer TAG_W = acf_clog2(GATHER_ROWS);

  // Queue entry: root fields with first and last of row marks
  localparam integer QE_FIRST = FE_W;
  localparam integer QE_LAST = FE_W + 1;
  localparam integer QE_W = FE_W + 2;

  // Exponent sums: up to five rotated degrees and one logarithm
  localparam integer MEXP_W = acf_clog2(FCR + 2 * T_MAX + 1);
  localparam integer ESUM_W = EXP_W + 3;
  localparam [MEXP_W-1:0] FCR_EXP = FCR[MEXP_W-1:0];
  localparam [TAG_W:0] GATHER_LIMIT = GATHER_ROWS[TAG_W:0];

  // Queue push
  // The queue is a register array rather than a RAM because one push writes
  // up to LANES entries and the pick reads four at any offset.
  reg [FQ_AW-1:0] fq_wr_ptr_q;
  reg [FQ_AW-1:0] fq_rd_ptr_q;
  reg [FQ_AW:0] fq_count_q;
  reg [QE_W-1:0] fq_entry_q[0:FQ_DEPTH-1];
  reg [ROW_W-1:0] fq_row_q[0:FQ_DEPTH-1];
  reg [T_W-1:0] fq_t_q[0:FQ_DEPTH-1];

  reg [FQ_DEPTH*QE_W-1:0] push_rotated;
  reg [FQ_DEPTH-1:0] push_slot;
  reg [LCNT_W-1:0] push_last;
  reg [FQ_AW-1:0] push_offset;
  integer stage;
  integer entry;
  integer queue_slot;

  // Rotate the compacted entries up to the write pointer, one bit per stage
  always @* begin
    push_rotated = {(FQ_DEPTH * QE_W) {1'b0}};
    push_last = chn_fq_count - 1'b1;
    for (entry = 0; entry < LANES; entry = entry + 1) begin
      push_rotated[entry*QE_W+:FE_W] = chn_fq_entries[entry*FE_W+:FE_W];
      push_rotated[entry*QE_W+QE_FIRST] = (entry == 0);
      push_rotated[entry*QE_W+QE_LAST] = (entry[LCNT_W-1:0] == push_last);
    end
    for (stage = 0; stage < FQ_AW; stage = stage + 1) begin
      if (fq_wr_ptr_q[stage]) begin
        push_rotated = (push_rotated << ((1 << stage) * QE_W)) |
            (push_rotated >> ((FQ_DEPTH - (1 << stage)) * QE_W));
      end
    end
    for (entry = 0; entry < FQ_DEPTH; entry = entry + 1) begin
      push_offset = entry[FQ_AW-1:0] - fq_wr_ptr_q;
      push_slot[entry] = chn_fq_push &&
          ({1'b0, push_offset} < {{(FQ_AW + 1 - LCNT_W) {1'b0}}, chn_fq_count});
    end
  end

  always @(posedge clk) begin
    for (queue_slot = 0; queue_slot < FQ_DEPTH; queue_slot = queue_slot + 1) begin
      if (push_slot[queue_slot]) begin
        fq_entry_q[queue_slot] <= push_rotated[queue_slot*QE_W+:QE_W];
        fq_row_q[queue_slot] <= chn_fq_row;
        fq_t_q[queue_slot] <= chn_fq_t;
      end
    end
  end

  // Group pick
  // Up to four entries leave the head in order. The first entry of a row
  // takes the next gather slot, so the pick stops at a row start when all
  // slots are in use.
  reg [TAG_W-1:0] gth_alloc_ptr_q;
  reg [TAG_W:0] gth_used_q;
  reg [FNY_LANES-1:0] pick_take;
  reg [FNY_LANES*QE_W-1:0] pick_entry;
  reg [FNY_LANES*ROW_W-1:0] pick_row;
  reg [FNY_LANES*T_W-1:0] pick_t;
  reg [FNY_LANES*TAG_W-1:0] pick_tag;
  reg [GROUP_W-1:0] pick_count;
  reg [GROUP_W-1:0] pick_new;
  reg [TAG_W-1:0] pick_offset;
  reg pick_open;
  reg [FQ_AW-1:0] pick_addr;
  integer pick_lane;

  always @* begin
    pick_take = {FNY_LANES{1'b0}};
    pick_count = {GROUP_W{1'b0}};
    pick_new = {GROUP_W{1'b0}};
    pick_offset = {TAG_W{1'b0}};
    pick_open = 1'b1;
    for (pick_lane = 0; pick_lane < FNY_LANES; pick_lane = pick_lane + 1) begin
      pick_addr = fq_rd_ptr_q + pick_lane[FQ_AW-1:0];
      pick_entry[pick_lane*QE_W+:QE_W] = fq_entry_q[pick_addr];
      pick_row[pick_lane*ROW_W+:ROW_W] = fq_row_q[pick_addr];
      pick_t[pick_lane*T_W+:T_W] = fq_t_q[pick_addr];
      if (fq_count_q <= pick_lane[FQ_AW:0]) begin
        pick_open = 1'b0;
      end else if (fq_entry_q[pick_addr][QE_FIRST] &&
                   (gth_used_q + {{(TAG_W + 1 - GROUP_W) {1'b0}}, pick_new} >= GATHER_LIMIT)) begin
        pick_open = 1'b0;
      end
      if (pick_open) begin
        pick_take[pick_lane] = 1'b1;
        pick_count = pick_count + 1'b1;
        if (fq_entry_q[pick_addr][QE_FIRST]) begin
          pick_new = pick_new + 1'b1;
          pick_offset = pick_offset + 1'b1;
        end
      end
      pick_tag[pick_lane*TAG_W+:TAG_W] = gth_alloc_ptr_q + pick_offset - 1'b1;
    end
  end

  wire [FQ_AW:0] fq_push_amount = {{(FQ_AW + 1 - LCNT_W) {1'b0}}, chn_fq_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_wr_ptr_q <= {FQ_AW{1'b0}};
      fq_rd_ptr_q <= {FQ_AW{1'b0}};
      fq_count_q  <= {(FQ_AW + 1) {1'b0}};
    end else begin
      fq_wr_ptr_q <= fq_wr_ptr_q + (chn_fq_push ? fq_push_amount[FQ_AW-1:0] : {FQ_AW{1'b0}});
      fq_rd_ptr_q <= fq_rd_ptr_q + {{(FQ_AW - GROUP_W) {1'b0}}, pick_count};
      fq_count_q  <= fq_count_q + (chn_fq_push ? fq_push_amount : {(FQ_AW + 1) {1'b0}}) -
          {{(FQ_AW + 1 - GROUP_W) {1'b0}}, pick_count};
    end
  end

  // Log and antilog tables
  wire [EXP_W-1:0] log_table[0:GF_ORDER];
  wire [SYM_W-1:0] antilog_table[0:GF_ORDER];

  genvar gi;
  generate
    for (gi = 0; gi < GF_ORDER; gi = gi + 1) begin : g_table
      localparam [SYM_W-1:0] POWER = gf_alpha_pow(gi);
      localparam [EXP_W-1:0] EXPONENT = gi;
      assign log_table[POWER]  = EXPONENT;
      assign antilog_table[gi] = POWER;
    end
  endgenerate

  // Exponent 2^SYM_W - 1 stands for zero, which the antilog table maps to one.
  // A zero Lambda_odd has no logarithm and gives a wrong value, which is
  // harmless because such a root is repeated and the root count fails.
  assign log_table[0] = {EXP_W{1'b0}};
  assign antilog_table[GF_ORDER] = {{(SYM_W - 1) {1'b0}}, 1'b1};

  // Lanes
  wire [FNY_LANES-1:0] s5_valid;
  wire [FNY_LANES-1:0] s5_last;
  wire [FNY_LANES*TAG_W-1:0] s5_tag;
  wire [FNY_LANES*LANE_W-1:0] s5_lane;
  wire [FNY_LANES*SYM_W-1:0] s5_value;

  generate
    for (gi = 0; gi < FNY_LANES; gi = gi + 1) begin : g_lane
      reg [4:0] valid_q;
      reg [QE_W-1:0] s1_entry_q;
      reg [T_W-1:0] s1_t_q;
      reg [TAG_W-1:0] s1_tag_q;
      wire [EXP_W-1:0] degree;
      wire [SYM_W-1:0] odd;
      wire [MEXP_W-1:0] position_exp;
      reg [ESUM_W-1:0] position_sum;
      reg [EXP_W-1:0] rotated;
      reg [ESUM_W-1:0] s2_sum_q;
      reg [EXP_W-1:0] s2_log_q;
      reg [ESUM_W-1:0] s3_total;
      reg [EXP_W:0] s3_fold;
      reg [EXP_W-1:0] s3_exp_q;
      reg [SYM_W-1:0] s4_factor_q;
      reg [SYM_W-1:0] s5_value_q;
      reg [SYM_W-1:0] omg_q[2:4];
      reg [LANE_W-1:0] lane_q[2:5];
      reg [TAG_W-1:0] tag_q[2:5];
      reg last_q[2:5];
      integer bit_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 5'd0;
        end else begin
          valid_q <= {valid_q[3:0], pick_take[gi]};
        end
      end

      always @(posedge clk) begin
        if (pick_take[gi]) begin
          s1_entry_q <= pick_entry[gi*QE_W+:QE_W];
          s1_t_q <= pick_t[gi*T_W+:T_W];
          s1_tag_q <= pick_tag[gi*TAG_W+:TAG_W];
        end
      end

      assign degree = s1_entry_q[FE_DEG+:N_W];
      assign odd = s1_entry_q[FE_ODD+:SYM_W];
      assign position_exp = FCR_EXP + {s1_t_q, 1'b0};

      // Since 2^SYM_W = 1 modulo 2^SYM_W - 1, multiplying the degree by 2^i
      // is a rotation, and (FCR+2t)*d becomes a sum of rotated degrees.
      always @* begin
        position_sum = {ESUM_W{1'b0}};
        for (bit_index = 0; bit_index < MEXP_W; bit_index = bit_index + 1) begin
          rotated = (degree << bit_index) | (degree >> (EXP_W - bit_index));
          if (position_exp[bit_index]) position_sum = position_sum + {3'b000, rotated};
        end
      end

      always @(posedge clk) begin
        s2_sum_q  <= position_sum;
        s2_log_q  <= log_table[odd];
        omg_q[2]  <= s1_entry_q[FE_OMG+:SYM_W];
        lane_q[2] <= s1_entry_q[FE_LANE+:LANE_W];
        tag_q[2]  <= s1_tag_q;
        last_q[2] <= s1_entry_q[QE_LAST];
      end

      // Fold with end-around carry, then negate by inversion
      always @* begin
        s3_total = s2_sum_q + {3'b000, s2_log_q};
        s3_fold  = {1'b0, s3_total[EXP_W-1:0]} + {{(EXP_W - 2) {1'b0}}, s3_total[ESUM_W-1:EXP_W]};
        s3_fold  = {1'b0, s3_fold[EXP_W-1:0]} + {{EXP_W{1'b0}}, s3_fold[EXP_W]};
      end

      always @(posedge clk) begin
        s3_exp_q <= ~s3_fold[EXP_W-1:0];
        s4_factor_q <= antilog_table[s3_exp_q];
        s5_value_q <= gf_mul(s4_factor_q, omg_q[4]);
        omg_q[3] <= omg_q[2];
        omg_q[4] <= omg_q[3];
        lane_q[3] <= lane_q[2];
        lane_q[4] <= lane_q[3];
        lane_q[5] <= lane_q[4];
        tag_q[3] <= tag_q[2];
        tag_q[4] <= tag_q[3];
        tag_q[5] <= tag_q[4];
        last_q[3] <= last_q[2];
        last_q[4] <= last_q[3];
        last_q[5] <= last_q[4];
      end

      assign s5_valid[gi] = valid_q[4];
      assign s5_last[gi] = last_q[5];
      assign s5_tag[gi*TAG_W+:TAG_W] = tag_q[5];
      assign s5_lane[gi*LANE_W+:LANE_W] = lane_q[5];
      assign s5_value[gi*SYM_W+:SYM_W] = s5_value_q;
    end
  endgenerate

  // Gather slots
  reg [TAG_W-1:0] gth_drain_ptr_q;
  reg [GATHER_ROWS-1:0] gth_done_q;
  reg [ROW_W-1:0] gth_row_q[0:GATHER_ROWS-1];
  reg [DATA_W-1:0] gth_data_q[0:GATHER_ROWS-1];
  reg [DATA_W-1:0] gth_merge[0:GATHER_ROWS-1];
  reg [GATHER_ROWS-1:0] gth_complete;
  wire gth_drain;
  integer merge_row;
  integer merge_lane;
  integer merge_cell;
  integer row_slot;
  integer alloc_lane;

  always @* begin
    for (merge_row = 0; merge_row < GATHER_ROWS; merge_row = merge_row + 1) begin
      gth_merge[merge_row] = gth_data_q[merge_row];
      gth_complete[merge_row] = 1'b0;
      for (merge_lane = 0; merge_lane < FNY_LANES; merge_lane = merge_lane + 1) begin
        if (s5_valid[merge_lane] && (s5_tag[merge_lane*TAG_W+:TAG_W] == merge_row[TAG_W-1:0])) begin
          gth_complete[merge_row] = gth_complete[merge_row] | s5_last[merge_lane];
          for (merge_cell = 0; merge_cell < LANES; merge_cell = merge_cell + 1) begin
            if (s5_lane[merge_lane*LANE_W+:LANE_W] == merge_cell[LANE_W-1:0]) begin
              gth_merge[merge_row][merge_cell*SYM_W+:SYM_W] = s5_value[merge_lane*SYM_W+:SYM_W];
            end
          end
        end
      end
    end
  end

  // The oldest row leaves in the cycle its last values arrive
  assign gth_drain = gth_done_q[gth_drain_ptr_q] || gth_complete[gth_drain_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gth_alloc_ptr_q <= {TAG_W{1'b0}};
      gth_drain_ptr_q <= {TAG_W{1'b0}};
      gth_used_q <= {(TAG_W + 1) {1'b0}};
      gth_done_q <= {GATHER_ROWS{1'b0}};
      for (row_slot = 0; row_slot < GATHER_ROWS; row_slot = row_slot + 1) begin
        gth_data_q[row_slot] <= {DATA_W{1'b0}};
      end
    end else begin
      gth_alloc_ptr_q <= gth_alloc_ptr_q + pick_offset;
      gth_drain_ptr_q <= gth_drain_ptr_q + {{(TAG_W - 1) {1'b0}}, gth_drain};
      gth_used_q <= gth_used_q + {{(TAG_W + 1 - GROUP_W) {1'b0}}, pick_new} -
          {{TAG_W{1'b0}}, gth_drain};
      for (row_slot = 0; row_slot < GATHER_ROWS; row_slot = row_slot + 1) begin
        if (gth_drain && (row_slot[TAG_W-1:0] == gth_drain_ptr_q)) begin
          gth_done_q[row_slot] <= 1'b0;
          gth_data_q[row_slot] <= {DATA_W{1'b0}};
        end else begin
          gth_done_q[row_slot] <= gth_done_q[row_slot] | gth_complete[row_slot];
          gth_data_q[row_slot] <= gth_merge[row_slot];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (alloc_lane = 0; alloc_lane < FNY_LANES; alloc_lane = alloc_lane + 1) begin
      if (pick_take[alloc_lane] && pick_entry[alloc_lane*QE_W+QE_FIRST]) begin
        gth_row_q[pick_tag[alloc_lane*TAG_W+:TAG_W]] <= pick_row[alloc_lane*ROW_W+:ROW_W];
      end
    end
  end

  // Error row write
  reg err_wr_q;
  reg [ROW_W-1:0] err_row_q;
  reg [DATA_W-1:0] err_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_wr_q <= 1'b0;
    end else begin
      err_wr_q <= gth_drain;
    end
  end

  always @(posedge clk) begin
    if (gth_drain) begin
      err_row_q  <= gth_row_q[gth_drain_ptr_q];
      err_data_q <= gth_merge[gth_drain_ptr_q];
    end
  end

  assign fny_err_wr   = err_wr_q;
  assign fny_err_row  = err_row_q;
  assign fny_err_data = err_data_q;

endmodule
