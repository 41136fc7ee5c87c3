// Keeps every received beat in the delay buffer until its error row is known,
// then reads the rows strictly in order and applies the error rows of words with
// an ok verdict. A correct-mode word leaves as one burst timed from its virtual
// start, and detect-only rows leave as soon as they are D_BYPASS old. One status
// per word comes from an in-order walker over the word schedule, so a detect-only
// status never overtakes the status of an earlier correct-mode word. A detect-only
// status leaves with the word's last beat at the earliest.
module acf_corrector #(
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
    ing_row_wr_s1,
    ing_row_addr_s1,
    ing_row_data_s1,
    ing_row_first_s1,
    ing_row_detect_s1,
    ing_row_ts_s1,
    syn_end_valid,
    syn_end_desc,
    syn_end_zero,
    chn_vrd_valid,
    chn_vrd_seq,
    chn_vrd_ok,
    fny_err_wr,
    fny_err_row,
    fny_err_data,
    cor_out_valid,
    cor_out_soc,
    cor_out_data,
    cor_out_poison,
    cor_sts_valid,
    cor_sts_uncorr,
    cor_sts_detect,
    cor_sts_cut,
    cor_sts_symbols,
    cor_sts_bits,
    cor_sts_erasures
);

  `include "acf_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] ing_ts_now;

  // Delay-buffer write and row tags
  input wire ing_row_wr_s1;
  input wire [ROW_W-1:0] ing_row_addr_s1;
  input wire [DATA_W-1:0] ing_row_data_s1;
  input wire ing_row_first_s1;
  input wire ing_row_detect_s1;
  input wire [TS_W-1:0] ing_row_ts_s1;

  // Word records
  input wire syn_end_valid;
  input wire [WD_W-1:0] syn_end_desc;
  input wire syn_end_zero;

  // Verdicts and error rows
  input wire chn_vrd_valid;
  input wire [SEQ_W-1:0] chn_vrd_seq;
  input wire chn_vrd_ok;
  input wire fny_err_wr;
  input wire [ROW_W-1:0] fny_err_row;
  input wire [DATA_W-1:0] fny_err_data;

  // Output beats
  output wire cor_out_valid;
  output wire cor_out_soc;
  output wire [DATA_W-1:0] cor_out_data;
  output wire cor_out_poison;

  // Word status
  output wire cor_sts_valid;
  output wire cor_sts_uncorr;
  output wire cor_sts_detect;
  output wire cor_sts_cut;
  output wire [L_W-1:0] cor_sts_symbols;
  output wire [BITCNT_W-1:0] cor_sts_bits;
  output wire [F_W-1:0] cor_sts_erasures;

  localparam integer DUE_OFFSET = LATENCY - READ_LEAD;
  localparam integer DETECT_AGE = D_BYPASS - READ_LEAD;
  localparam integer GROUPS = 4;
  localparam integer GROUP_LANES = (LANES + GROUPS - 1) / GROUPS;
  localparam integer SYMPOP_W = acf_clog2(SYM_W + 1);
  localparam integer GSYM_W = acf_clog2(GROUP_LANES + 1);
  localparam integer GBIT_W = acf_clog2(GROUP_LANES * SYM_W + 1);

  integer lane;
  integer bit_index;
  integer group;

  // Descriptor fields
  wire [SEQ_W-1:0] rec_seq = syn_end_desc[WD_SEQ+:SEQ_W];
  wire [TS_W-1:0] rec_vts = syn_end_desc[WD_VTS+:TS_W];
  wire [BEAT_W-1:0] rec_k = syn_end_desc[WD_K+:BEAT_W];
  wire [ROW_W-1:0] rec_row = syn_end_desc[WD_ROW+:ROW_W];
  wire rec_detect = (DETECT_EN != 0) && syn_end_desc[WD_DET];
  wire rec_cut = syn_end_desc[WD_CUT];
  wire [F_W-1:0] rec_f = (ERASURE_EN != 0) ? syn_end_desc[WD_F+:F_W] : {F_W{1'b0}};
  wire rec_iter = syn_end_desc[WD_ITER];

  // Row tags
  reg [ROWS-1:0] row_full;
  reg [ROWS-1:0] row_first;
  reg [ROWS-1:0] row_detect;
  reg [TS_W-1:0] row_ts[0:ROWS-1];
  reg [ROWS-1:0] err_valid;

  // Word schedule
  reg [WORDS-1:0] sched_valid;
  reg [WORDS-1:0] sched_detect;
  reg [WORDS-1:0] sched_cut;
  reg [WORDS-1:0] sched_iter;
  reg [WORDS-1:0] sched_zero;
  reg [WORDS-1:0] vrd_valid;
  reg [WORDS-1:0] vrd_ok;
  reg [TS_W-1:0] sched_due[0:WORDS-1];
  reg [ROW_W-1:0] sched_end[0:WORDS-1];
  reg [BEAT_W-1:0] sched_k[0:WORDS-1];
  reg [F_W-1:0] sched_f[0:WORDS-1];

  // Read side
  reg [ROW_W-1:0] rd_ptr;
  reg [SEQ_W-1:0] rd_seq;
  reg rd_burst;
  reg [BEAT_W-1:0] rd_left;
  reg [SEQ_W-1:0] rd_burst_seq;

  wire head_full = row_full[rd_ptr];
  wire head_first = row_first[rd_ptr];
  wire head_detect = (DETECT_EN != 0) && row_detect[rd_ptr];
  wire [TS_W-1:0] head_age = ing_ts_now - row_ts[rd_ptr];
  wire [BEAT_W-1:0] head_k = sched_k[rd_seq];

  wire rd_detect_go = !rd_burst && head_full && head_detect && (head_age >= DETECT_AGE[TS_W-1:0]);
  // A burst starts only in its exact due cycle. A head row that got there late
  // would wait a whole counter period, so the bound checker treats it as an error.
  wire rd_burst_go = !rd_burst && head_full && head_first && !head_detect &&
      sched_valid[rd_seq] && (sched_due[rd_seq] == ing_ts_now);
  wire rd_issue = rd_burst || rd_detect_go || rd_burst_go;
  wire rd_last = rd_burst_go ? (head_k == 1) : (rd_left == 1);
  wire [SEQ_W-1:0] rd_word_seq = rd_burst ? rd_burst_seq : rd_seq;

  // Read pipeline, stage 1 (RAM access)
  reg s1_valid;
  reg s1_first;
  reg s1_last;
  reg s1_detect;
  reg s1_errv;
  reg [SEQ_W-1:0] s1_seq;

  // Stage 2 (applied error row statistics)
  reg s2_valid;
  reg s2_first;
  reg s2_last;
  reg s2_uncorr;
  reg s2_cut;
  reg [F_W-1:0] s2_f;
  reg [SYMPOP_W*LANES-1:0] s2_pop;
  reg [LANES-1:0] s2_nonzero;

  // Stage 3 (group sums)
  reg s3_valid;
  reg s3_first;
  reg s3_last;
  reg s3_uncorr;
  reg s3_cut;
  reg [F_W-1:0] s3_f;
  reg [GSYM_W*GROUPS-1:0] s3_gsym;
  reg [GBIT_W*GROUPS-1:0] s3_gbit;

  // Word totals
  reg [L_W-1:0] acc_symbols;
  reg [BITCNT_W-1:0] acc_bits;

  // Status walker
  reg [SEQ_W-1:0] sts_seq;

  // Output registers
  reg out_valid_q;
  reg out_soc_q;
  reg out_poison_q;
  reg [DATA_W-1:0] out_data_q;
  reg sts_valid_q;
  reg sts_uncorr_q;
  reg sts_detect_q;
  reg sts_cut_q;
  reg [L_W-1:0] sts_symbols_q;
  reg [BITCNT_W-1:0] sts_bits_q;
  reg [F_W-1:0] sts_erasures_q;

  wire [DATA_W-1:0] dly_rd_data;
  wire [DATA_W-1:0] err_rd_data;

  // Buffers
  acf_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_delay_ram (
      .clk(clk),
      .wr_en(ing_row_wr_s1),
      .wr_addr(ing_row_addr_s1),
      .wr_data(ing_row_data_s1),
      .rd_en(rd_issue),
      .rd_addr(rd_ptr),
      .rd_data(dly_rd_data)
  );

  acf_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_error_ram (
      .clk(clk),
      .wr_en(fny_err_wr),
      .wr_addr(fny_err_row),
      .wr_data(fny_err_data),
      .rd_en(rd_issue),
      .rd_addr(rd_ptr),
      .rd_data(err_rd_data)
  );

  // Row tags and flags
  always @(posedge clk) begin
    if (ing_row_wr_s1) begin
      row_first[ing_row_addr_s1] <= ing_row_first_s1;
      row_detect[ing_row_addr_s1] <= ing_row_detect_s1;
      row_ts[ing_row_addr_s1] <= ing_row_ts_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_full  <= {ROWS{1'b0}};
      err_valid <= {ROWS{1'b0}};
    end else begin
      if (rd_issue) row_full[rd_ptr] <= 1'b0;
      if (ing_row_wr_s1) row_full[ing_row_addr_s1] <= 1'b1;
      if (fny_err_wr) err_valid[fny_err_row] <= 1'b1;
      if (ing_row_wr_s1) err_valid[ing_row_addr_s1] <= 1'b0;
    end
  end

  // Word schedule
  wire sts_advance;
  wire rec_hit;
  wire [ROW_W-1:0] rec_end;

  always @(posedge clk) begin
    if (syn_end_valid) begin
      sched_detect[rec_seq] <= rec_detect;
      sched_cut[rec_seq] <= rec_cut;
      sched_iter[rec_seq] <= rec_iter;
      sched_zero[rec_seq] <= syn_end_zero;
      sched_due[rec_seq] <= rec_vts + DUE_OFFSET[TS_W-1:0];
      sched_end[rec_seq] <= rec_end;
      sched_k[rec_seq] <= rec_k;
      sched_f[rec_seq] <= rec_f;
    end
    if (chn_vrd_valid) vrd_ok[chn_vrd_seq] <= chn_vrd_ok;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid <= {WORDS{1'b0}};
      vrd_valid   <= {WORDS{1'b0}};
    end else begin
      if (sts_advance) sched_valid[sts_seq] <= 1'b0;
      if (syn_end_valid && !(sts_advance && rec_hit)) sched_valid[rec_seq] <= 1'b1;
      if (syn_end_valid) begin
        vrd_valid[rec_seq] <= 1'b0;
      end
      if (chn_vrd_valid) vrd_valid[chn_vrd_seq] <= 1'b1;
    end
  end

  // Read scheduling
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= {ROW_W{1'b0}};
      rd_seq <= {SEQ_W{1'b0}};
      rd_burst <= 1'b0;
      rd_left <= {BEAT_W{1'b0}};
      rd_burst_seq <= {SEQ_W{1'b0}};
    end else begin
      if (rd_issue) rd_ptr <= rd_ptr + 1'b1;
      if (rd_issue && head_first) rd_seq <= rd_seq + 1'b1;
      if (rd_burst_go) begin
        rd_burst <= (head_k != 1);
        rd_left <= head_k - 1'b1;
        rd_burst_seq <= rd_seq;
      end else if (rd_burst) begin
        rd_burst <= (rd_left != 1);
        rd_left  <= rd_left - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_first  <= 1'b0;
      s1_last   <= 1'b0;
      s1_detect <= 1'b0;
      s1_errv   <= 1'b0;
      s1_seq    <= {SEQ_W{1'b0}};
    end else begin
      s1_valid  <= rd_issue;
      s1_first  <= head_first;
      s1_last   <= rd_last && !rd_detect_go;
      s1_detect <= rd_detect_go;
      s1_errv   <= err_valid[rd_ptr];
      s1_seq    <= rd_word_seq;
    end
  end

  // Correction
  wire s1_good = !s1_detect && sched_iter[s1_seq] && vrd_valid[s1_seq] && vrd_ok[s1_seq];
  wire s1_apply = s1_good && s1_errv;
  wire [DATA_W-1:0] applied_err = s1_apply ? err_rd_data : {DATA_W{1'b0}};

  reg [SYMPOP_W*LANES-1:0] lane_pop;
  reg [LANES-1:0] lane_nonzero;

  always @(*) begin
    lane_pop = {SYMPOP_W * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        lane_pop[lane*SYMPOP_W+:SYMPOP_W] = lane_pop[lane*SYMPOP_W+:SYMPOP_W] +
            applied_err[lane*SYM_W+bit_index];
      end
      lane_nonzero[lane] = |applied_err[lane*SYM_W+:SYM_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_soc_q    <= 1'b0;
      out_poison_q <= 1'b0;
      out_data_q   <= {DATA_W{1'b0}};
    end else begin
      out_valid_q  <= s1_valid;
      out_soc_q    <= s1_valid && s1_first;
      out_poison_q <= s1_valid && !s1_detect && !s1_good;
      if (s1_valid) out_data_q <= dly_rd_data ^ applied_err;
    end
  end

  // Statistics pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
      s2_last  <= 1'b0;
      s3_valid <= 1'b0;
      s3_first <= 1'b0;
      s3_last  <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !s1_detect;
      s2_first <= s1_first;
      s2_last  <= s1_last;
      s3_valid <= s2_valid;
      s3_first <= s2_first;
      s3_last  <= s2_last;
    end
  end

  always @(posedge clk) begin
    s2_uncorr <= !s1_good;
    s2_cut <= sched_cut[s1_seq];
    s2_f <= sched_f[s1_seq];
    s2_pop <= lane_pop;
    s2_nonzero <= lane_nonzero;
    s3_uncorr <= s2_uncorr;
    s3_cut <= s2_cut;
    s3_f <= s2_f;
  end

  reg [GSYM_W*GROUPS-1:0] group_sym;
  reg [GBIT_W*GROUPS-1:0] group_bit;

  always @(*) begin
    group_sym = {GSYM_W * GROUPS{1'b0}};
    group_bit = {GBIT_W * GROUPS{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (lane = group * GROUP_LANES; lane < (group + 1) * GROUP_LANES; lane = lane + 1) begin
        if (lane < LANES) begin
          group_sym[group*GSYM_W+:GSYM_W] = group_sym[group*GSYM_W+:GSYM_W] +
              {{(GSYM_W - 1) {1'b0}}, s2_nonzero[lane]};
          group_bit[group*GBIT_W+:GBIT_W] = group_bit[group*GBIT_W+:GBIT_W] +
              {{(GBIT_W - SYMPOP_W) {1'b0}}, s2_pop[lane*SYMPOP_W+:SYMPOP_W]};
        end
      end
    end
  end

  always @(posedge clk) begin
    s3_gsym <= group_sym;
    s3_gbit <= group_bit;
  end

  reg [L_W-1:0] beat_symbols;
  reg [BITCNT_W-1:0] beat_bits;

  always @(*) begin
    beat_symbols = {L_W{1'b0}};
    beat_bits = {BITCNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      beat_symbols = beat_symbols + {{(L_W - GSYM_W) {1'b0}}, s3_gsym[group*GSYM_W+:GSYM_W]};
      beat_bits = beat_bits + {{(BITCNT_W - GBIT_W) {1'b0}}, s3_gbit[group*GBIT_W+:GBIT_W]};
    end
  end

  wire [L_W-1:0] word_symbols = s3_first ? beat_symbols : acc_symbols + beat_symbols;
  wire [BITCNT_W-1:0] word_bits = s3_first ? beat_bits : acc_bits + beat_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_symbols <= {L_W{1'b0}};
      acc_bits <= {BITCNT_W{1'b0}};
    end else if (s3_valid) begin
      acc_symbols <= word_symbols;
      acc_bits <= word_bits;
    end
  end

  // Status walker
  // A record for the word at the walker is used in its arrival cycle, which is
  // three cycles after the word's last beat or its cutting SOC. We count a word's
  // rows as gone once the read of its last row has issued, because that row
  // reaches the output in the same cycle as a status decided now. Together this
  // puts a drained detect-only status D_BYPASS cycles after the word's end.
  assign rec_hit = syn_end_valid && (rec_seq == sts_seq);
  assign rec_end = rec_row + {{(ROW_W - BEAT_W) {1'b0}}, rec_k};
  wire walk_valid = sched_valid[sts_seq] || rec_hit;
  wire walk_detect = rec_hit ? rec_detect : (DETECT_EN != 0) && sched_detect[sts_seq];
  wire walk_zero = rec_hit ? syn_end_zero : sched_zero[sts_seq];
  wire walk_cut = rec_hit ? rec_cut : sched_cut[sts_seq];
  wire [F_W-1:0] walk_f = rec_hit ? rec_f : sched_f[sts_seq];
  wire [ROW_W-1:0] walk_end = rec_hit ? rec_end : sched_end[sts_seq];
  wire [ROW_W-1:0] walk_past = rd_ptr - walk_end;
  wire walk_done = !walk_past[ROW_W-1];
  wire cor_emit = s3_valid && s3_last;
  wire det_emit = !cor_emit && walk_valid && walk_detect && walk_done;

  assign sts_advance = cor_emit || det_emit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_seq <= {SEQ_W{1'b0}};
      sts_valid_q <= 1'b0;
      sts_uncorr_q <= 1'b0;
      sts_detect_q <= 1'b0;
      sts_cut_q <= 1'b0;
      sts_symbols_q <= {L_W{1'b0}};
      sts_bits_q <= {BITCNT_W{1'b0}};
      sts_erasures_q <= {F_W{1'b0}};
    end else begin
      sts_valid_q <= sts_advance;
      if (sts_advance) sts_seq <= sts_seq + 1'b1;
      if (cor_emit) begin
        sts_uncorr_q <= s3_uncorr;
        sts_detect_q <= 1'b0;
        sts_cut_q <= s3_cut;
        sts_symbols_q <= word_symbols;
        sts_bits_q <= word_bits;
        sts_erasures_q <= s3_f;
      end else if (det_emit) begin
        sts_uncorr_q <= !walk_zero || walk_cut;
        sts_detect_q <= 1'b1;
        sts_cut_q <= walk_cut;
        sts_symbols_q <= {L_W{1'b0}};
        sts_bits_q <= {BITCNT_W{1'b0}};
        sts_erasures_q <= walk_f;
      end
    end
  end

  assign cor_out_valid = out_valid_q;
  assign cor_out_soc = out_soc_q;
  assign cor_out_data = out_data_q;
  assign cor_out_poison = out_poison_q;
  assign cor_sts_valid = sts_valid_q;
  assign cor_sts_uncorr = sts_uncorr_q;
  assign cor_sts_detect = sts_detect_q;
  assign cor_sts_cut = sts_cut_q;
  assign cor_sts_symbols = sts_symbols_q;
  assign cor_sts_bits = sts_bits_q;
  assign cor_sts_erasures = sts_erasures_q;

endmodule
