// Encoder parity. We treat the parity symbols as erasures at degrees
// 0 .. 2t-1 of the word with its parity lanes zeroed. A chain of constant
// stages multiplies the word's syndromes by (1 + alpha^i x) for every i < 2t,
// mod x^2t, and parity i is that evaluator at alpha^-i times a constant per
// (t, i). The result is rotated by the pad into the last two beats.
module acf_enc_parity #(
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
    syn_rec_syn,
    par_tail_data,
    par_tail_mask
);

  `include "acf_defs.vh"
  localparam integer SYN_W = NSYN * SYM_W;
  localparam integer TAIL_LANES = 2 * LANES;

  // Chain registers fill the cycles left between the syndrome record at
  // E + 4 and the tail register at E + ENC_LATENCY - 2.
  localparam integer GROUPS = ENC_LATENCY - 9;

  input wire clk;
  input wire rst_n;

  // Syndrome record of the masked word
  input wire syn_rec_valid;
  input wire [WD_W-1:0] syn_rec_desc;
  input wire [SYN_W-1:0] syn_rec_syn;

  // Parity and pad lanes of the last two beats, lane q counted from the end
  output wire [TAIL_LANES*SYM_W-1:0] par_tail_data;
  output wire [TAIL_LANES-1:0] par_tail_mask;

  // Elaboration stops in a build whose words are too short for this pipeline
  // (ENC_LATENCY under 10) or whose parity could spill into a third beat.
  generate
    if (GROUPS < 1 || NSYN > LANES + 1) begin : g_unsupported
      acf_enc_parity_unsupported_build u_unsupported ();
    end
  endgenerate

  // Chain stage i sits in group (i * GROUPS) / NSYN
  function integer stage_group;
    input integer i;
    begin
      stage_group = (i * GROUPS) / NSYN;
    end
  endfunction

  localparam [SYM_W-1:0] ONE = 1;

  // alpha^(-i*FCR) / prod over m < 2t, m != i of (1 + alpha^(m-i))
  function [SYM_W-1:0] parity_scale;
    input integer t;
    input integer i;
    reg [SYM_W-1:0] product;
    integer m;
    begin
      product = {{(SYM_W - 1) {1'b0}}, 1'b1};
      for (m = 0; m < 2 * t; m = m + 1) begin
        if (m != i) product = gf_mul(product, gf_alpha_pow(m - i) ^ ONE);
      end
      if (i < 2 * t) parity_scale = gf_mul(gf_alpha_pow(-i * FCR), gf_inv_const(product));
      else parity_scale = {SYM_W{1'b0}};
    end
  endfunction

  function [SYN_W-1:0] step_roots;
    input integer count;
    integer i;
    begin
      step_roots = {SYN_W{1'b0}};
      for (i = 0; i < count; i = i + 1) step_roots[i*SYM_W+:SYM_W] = gf_alpha_pow(i);
    end
  endfunction

  localparam [SYN_W-1:0] STEP_ROOTS = step_roots(NSYN);

  // Evaluator chain, with the word's t and pad alongside
  reg [GROUPS-1:0] chain_valid;
  reg [T_W*GROUPS-1:0] chain_t;
  reg [LANE_W*GROUPS-1:0] chain_pad;
  reg [SYN_W*GROUPS-1:0] chain_poly;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire group_valid;
      wire [SYN_W-1:0] group_in;
      wire [T_W-1:0] group_t;
      wire [LANE_W-1:0] group_pad;
      reg [SYN_W-1:0] group_out;
      integer i;
      integer k;

      if (g == 0) begin : g_first
        // Cut words leave as received and skip the parity path
        assign group_valid = syn_rec_valid && !syn_rec_desc[WD_CUT];
        assign group_in = syn_rec_syn;
        assign group_t = syn_rec_desc[WD_T+:T_W];
        assign group_pad = syn_rec_desc[WD_PAD+:LANE_W];
      end else begin : g_next
        assign group_valid = chain_valid[g-1];
        assign group_in = chain_poly[(g-1)*SYN_W+:SYN_W];
        assign group_t = chain_t[(g-1)*T_W+:T_W];
        assign group_pad = chain_pad[(g-1)*LANE_W+:LANE_W];
      end

      always @* begin
        group_out = group_in;
        for (i = 0; i < NSYN; i = i + 1) begin
          if (stage_group(i) == g && i < 2 * group_t) begin
            for (k = NSYN - 1; k > 0; k = k - 1) begin
              group_out[k*SYM_W+:SYM_W] = group_out[k*SYM_W+:SYM_W] ^
                  gf_mul(group_out[(k-1)*SYM_W+:SYM_W], STEP_ROOTS[i*SYM_W+:SYM_W]);
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) chain_valid[g] <= 1'b0;
        else chain_valid[g] <= group_valid;
      end

      always @(posedge clk) begin
        if (group_valid) begin
          chain_poly[g*SYN_W+:SYN_W] <= group_out;
          chain_t[g*T_W+:T_W] <= group_t;
          chain_pad[g*LANE_W+:LANE_W] <= group_pad;
        end
      end
    end
  endgenerate

  wire [SYN_W-1:0] omega;
  wire [T_W-1:0] omega_t;
  wire omega_valid;

  assign omega = chain_poly[(GROUPS-1)*SYN_W+:SYN_W];
  assign omega_t = chain_t[(GROUPS-1)*T_W+:T_W];
  assign omega_valid = chain_valid[GROUPS-1];

  // Only Omega_0 .. Omega_2t-1 belong to the evaluator
  reg [SYN_W-1:0] omega_masked;
  integer j;

  always @* begin
    for (j = 0; j < NSYN; j = j + 1) begin
      omega_masked[j*SYM_W+:SYM_W] = (j < 2 * omega_t) ? omega[j*SYM_W+:SYM_W] : {SYM_W{1'b0}};
    end
  end

  // Evaluate at alpha^-i
  reg eval_valid;
  reg [T_W-1:0] eval_t;
  reg [LANE_W-1:0] eval_pad;
  reg [SYN_W-1:0] eval_value;

  wire [SYN_W-1:0] eval_next;

  genvar root;
  genvar term;
  generate
    for (root = 0; root < NSYN; root = root + 1) begin : g_eval
      wire [SYN_W-1:0] terms;
      reg [SYM_W-1:0] sum;
      integer m;

      for (term = 0; term < NSYN; term = term + 1) begin : g_term
        localparam [SYM_W-1:0] POWER = gf_alpha_pow(-root * term);
        assign terms[term*SYM_W+:SYM_W] = gf_mul(omega_masked[term*SYM_W+:SYM_W], POWER);
      end

      always @* begin
        sum = {SYM_W{1'b0}};
        for (m = 0; m < NSYN; m = m + 1) sum = sum ^ terms[m*SYM_W+:SYM_W];
      end

      assign eval_next[root*SYM_W+:SYM_W] = sum;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) eval_valid <= 1'b0;
    else eval_valid <= omega_valid;
  end

  always @(posedge clk) begin
    if (omega_valid) begin
      eval_t <= omega_t;
      eval_pad <= chain_pad[(GROUPS-1)*LANE_W+:LANE_W];
      eval_value <= eval_next;
    end
  end

  // Scale per (t, i)
  reg scale_valid;
  reg [T_W-1:0] scale_t;
  reg [LANE_W-1:0] scale_pad;
  reg [SYN_W-1:0] parity;

  wire [SYN_W-1:0] parity_next;

  genvar tv;
  generate
    for (root = 0; root < NSYN; root = root + 1) begin : g_scale
      wire [SYM_W*(T_MAX+1)-1:0] scale_table;
      wire [SYM_W-1:0] scale;

      for (tv = 0; tv <= T_MAX; tv = tv + 1) begin : g_t
        localparam [SYM_W-1:0] SCALE = parity_scale(tv, root);
        assign scale_table[tv*SYM_W+:SYM_W] = SCALE;
      end

      assign scale = scale_table[eval_t*SYM_W+:SYM_W];
      assign parity_next[root*SYM_W+:SYM_W] = gf_mul(eval_value[root*SYM_W+:SYM_W], scale);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid <= 1'b0;
    else scale_valid <= eval_valid;
  end

  always @(posedge clk) begin
    if (eval_valid) begin
      scale_t <= eval_t;
      scale_pad <= eval_pad;
      parity <= parity_next;
    end
  end

  // Rotate by the pad. Lane q from the end of the word carries parity q - pad.
  reg [TAIL_LANES*SYM_W-1:0] tail_data_next;
  reg [TAIL_LANES-1:0] tail_mask_next;
  reg [TAIL_LANES*SYM_W-1:0] tail_data;
  reg [TAIL_LANES-1:0] tail_mask;
  integer q;
  integer p;
  integer pad_lanes;
  integer parity_lanes;

  always @* begin
    pad_lanes = {{(32 - LANE_W) {1'b0}}, scale_pad};
    parity_lanes = 2 * {{(32 - T_W) {1'b0}}, scale_t};
    for (q = 0; q < TAIL_LANES; q = q + 1) begin
      tail_data_next[q*SYM_W+:SYM_W] = {SYM_W{1'b0}};
      for (p = 0; p < LANES; p = p + 1) begin
        if (pad_lanes == p && q >= p && q - p < NSYN) begin
          tail_data_next[q*SYM_W+:SYM_W] = parity[(q-p)*SYM_W+:SYM_W];
        end
      end
      tail_mask_next[q] = q < pad_lanes + parity_lanes;
    end
  end

  // The tail is loaded as beat B-2 of its word is merged and held for beat
  // B-1. The next complete word ends at least two cycles later, so it can
  // not replace the tail earlier.
  always @(posedge clk) begin
    if (scale_valid) begin
      tail_data <= tail_data_next;
      tail_mask <= tail_mask_next;
    end
  end

  assign par_tail_data = tail_data;
  assign par_tail_mask = tail_mask;

endmodule
