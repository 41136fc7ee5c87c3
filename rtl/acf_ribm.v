// One inversionless reformulated Berlekamp-Massey engine (riBM) for errata.
// The discrepancy array delta holds the syndromes at the bottom and a 1 at
// NSYN + 2t, so after exactly 2t iterations, one per cycle, the locator sits
// at cells NSYN..2*NSYN and the high part of Lambda(x)S(x) below it. The
// first F iterations multiply in (1 + X_j x) for each erasure on the same
// cell datapath, with gamma at 1 and theta following delta.
module acf_ribm #(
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
    rbm_load,
    rbm_load_t,
    rbm_load_f,
    rbm_load_syn,
    rbm_load_eras,
    rbm_release,
    rbm_busy,
    rbm_done,
    rbm_lam,
    rbm_omg,
    rbm_len
);

  `include "acf_defs.vh"

  localparam integer CELLS = 2 * NSYN + 1;
  localparam integer K_W = L_W + 2;
  localparam [SYM_W-1:0] GF_ONE = {{(SYM_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // Load, taken whenever the engine is free
  input wire rbm_load;
  input wire [T_W-1:0] rbm_load_t;
  input wire [F_W-1:0] rbm_load_f;
  input wire [NSYN*SYM_W-1:0] rbm_load_syn;
  input wire [NSYN*SYM_W-1:0] rbm_load_eras;

  // Result, held from the cycle after the last iteration until released
  input wire rbm_release;
  output wire rbm_busy;
  output wire rbm_done;
  output wire [(NSYN+1)*SYM_W-1:0] rbm_lam;
  output wire [NSYN*SYM_W-1:0] rbm_omg;
  output wire [L_W-1:0] rbm_len;

  reg rbm_busy_q;
  reg rbm_done_q;
  reg [L_W-1:0] rbm_left_q;
  reg signed [K_W-1:0] rbm_k_q;
  reg [L_W-1:0] rbm_len_q;
  reg [SYM_W-1:0] rbm_gamma_q;
  reg [CELLS*SYM_W-1:0] rbm_delta_q;
  reg [CELLS*SYM_W-1:0] rbm_theta_q;

  wire rbm_step;
  wire rbm_era_step;
  wire [SYM_W-1:0] rbm_era_x;
  wire [SYM_W-1:0] rbm_delta0;
  wire [SYM_W-1:0] rbm_coef;
  wire rbm_update;
  wire [CELLS*SYM_W-1:0] rbm_delta_shift;
  wire [CELLS*SYM_W-1:0] rbm_delta_next;
  wire [CELLS*SYM_W-1:0] rbm_theta_next;
  wire [CELLS*SYM_W-1:0] rbm_delta_init;
  wire [L_W-1:0] rbm_load_two_t;

  assign rbm_done = rbm_done_q;
  assign rbm_step = rbm_busy_q && !rbm_done_q;
  assign rbm_busy = rbm_busy_q;
  assign rbm_load_two_t = {{(L_W - T_W) {1'b0}}, rbm_load_t} << 1;

  // Discrepancy and the update decision
  assign rbm_delta0 = rbm_delta_q[0+:SYM_W];
  assign rbm_update = !rbm_era_step && (rbm_delta0 != {SYM_W{1'b0}}) && !rbm_k_q[K_W-1];
  assign rbm_coef = rbm_era_step ? rbm_era_x : rbm_delta0;
  assign rbm_delta_shift = {{SYM_W{1'b0}}, rbm_delta_q[CELLS*SYM_W-1:SYM_W]};

  // Cell array
  genvar pos;
  generate
    for (pos = 0; pos < CELLS; pos = pos + 1) begin : g_cell
      wire [SYM_W-1:0] above;
      wire [SYM_W-1:0] theta;
      wire [SYM_W-1:0] scaled_above;
      wire [SYM_W-1:0] scaled_theta;
      wire [SYM_W-1:0] delta_new;

      assign above = rbm_delta_shift[pos*SYM_W+:SYM_W];
      assign theta = rbm_theta_q[pos*SYM_W+:SYM_W];
      assign scaled_above = gf_mul(rbm_gamma_q, above);
      assign scaled_theta = gf_mul(rbm_coef, theta);
      assign delta_new = scaled_above ^ scaled_theta;
      assign rbm_delta_next[pos*SYM_W+:SYM_W] = delta_new;
      assign rbm_theta_next[pos*SYM_W+:SYM_W] = rbm_era_step ? delta_new :
          rbm_update ? above : theta;

      // Syndromes j >= 2t are dropped here, the 1 goes to NSYN + 2t
      if (pos < NSYN) begin : g_syn
        assign rbm_delta_init[pos*SYM_W+:SYM_W] =
            (pos < rbm_load_two_t) ? rbm_load_syn[pos*SYM_W+:SYM_W] : {SYM_W{1'b0}};
      end else begin : g_one
        assign rbm_delta_init[pos*SYM_W+:SYM_W] =
            (pos - NSYN == {{(32 - L_W) {1'b0}}, rbm_load_two_t}) ? GF_ONE : {SYM_W{1'b0}};
      end
    end
  endgenerate

  // Erasure iterations
  generate
    if (ERASURE_EN != 0) begin : g_era
      reg [F_W-1:0] rbm_era_cnt_q;
      reg [NSYN*SYM_W-1:0] rbm_eras_q;

      assign rbm_era_step = rbm_step && (rbm_era_cnt_q != {F_W{1'b0}});
      assign rbm_era_x = rbm_eras_q[0+:SYM_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rbm_era_cnt_q <= {F_W{1'b0}};
        end else if (rbm_load) begin
          rbm_era_cnt_q <= rbm_load_f;
        end else if (rbm_era_step) begin
          rbm_era_cnt_q <= rbm_era_cnt_q - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rbm_load) begin
          rbm_eras_q <= rbm_load_eras;
        end else if (rbm_era_step) begin
          rbm_eras_q <= {{SYM_W{1'b0}}, rbm_eras_q[NSYN*SYM_W-1:SYM_W]};
        end
      end
    end else begin : g_no_era
      wire unused_erasures;

      assign unused_erasures = ^{rbm_load_f, rbm_load_eras};
      assign rbm_era_step = 1'b0;
      assign rbm_era_x = {SYM_W{1'b0}};
    end
  endgenerate

  // Control. Done is a flop so that the issue and write logic start from it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbm_busy_q <= 1'b0;
      rbm_done_q <= 1'b0;
      rbm_left_q <= {L_W{1'b0}};
      rbm_k_q    <= {K_W{1'b0}};
      rbm_len_q  <= {L_W{1'b0}};
    end else if (rbm_load) begin
      rbm_busy_q <= 1'b1;
      rbm_done_q <= 1'b0;
      rbm_left_q <= rbm_load_two_t;
      rbm_k_q    <= {K_W{1'b0}};
      rbm_len_q  <= {L_W{1'b0}};
    end else if (rbm_step) begin
      rbm_left_q <= rbm_left_q - 1'b1;
      rbm_done_q <= (rbm_left_q == {{(L_W - 1) {1'b0}}, 1'b1});
      if (rbm_era_step) begin
        rbm_len_q <= rbm_len_q + 1'b1;
      end else if (rbm_update) begin
        rbm_len_q <= rbm_len_q + rbm_k_q[L_W-1:0] + 1'b1;
        rbm_k_q   <= -rbm_k_q - 1'b1;
      end else begin
        rbm_k_q <= rbm_k_q + 1'b1;
      end
    end else if (rbm_release) begin
      rbm_busy_q <= 1'b0;
      rbm_done_q <= 1'b0;
    end
  end

  // Datapath, qualified by rbm_busy_q
  always @(posedge clk) begin
    if (rbm_load) begin
      rbm_gamma_q <= GF_ONE;
      rbm_delta_q <= rbm_delta_init;
      rbm_theta_q <= rbm_delta_init;
    end else if (rbm_step) begin
      if (rbm_update) rbm_gamma_q <= rbm_delta0;
      rbm_delta_q <= rbm_delta_next;
      rbm_theta_q <= rbm_theta_next;
    end
  end

  assign rbm_lam = rbm_delta_q[NSYN*SYM_W+:(NSYN+1)*SYM_W];
  assign rbm_omg = rbm_delta_q[0+:NSYN*SYM_W];
  assign rbm_len = rbm_len_q;

endmodule
