// Derived sizes, timeline offsets and record layouts.
// Included inside every acf_ module after its parameter list.

`include "acf_gf.vh"

// Field and beat
localparam integer DATA_W = SYM_W * LANES;
localparam integer NSYN = 2 * T_MAX;
localparam integer B_MAX = (N_MAX + LANES - 1) / LANES;
localparam integer GF_ORDER = (1 << SYM_W) - 1;

// Widths
localparam integer LANE_W = acf_clog2(LANES);
localparam integer LCNT_W = acf_clog2(LANES + 1);
localparam integer N_W = acf_clog2(N_MAX + 1);
localparam integer T_W = acf_clog2(T_MAX + 1);
localparam integer BEAT_W = acf_clog2(B_MAX + 1);
localparam integer F_W = acf_clog2(NSYN + 2);
localparam integer L_W = acf_clog2(NSYN + 1);
localparam integer BITCNT_W = acf_clog2(NSYN * SYM_W + 1);
localparam integer EXP_W = SYM_W;

// Storage depths
localparam integer TS_W = 8;
localparam integer SLOT_W = 6;
localparam integer SLOTS = 1 << SLOT_W;
localparam integer SQ_DEPTH = 16;
localparam integer FQ_DEPTH = 64;
localparam integer ENC_ROWS = 32;

// Timeline, in cycles from a word's virtual start V
localparam integer SYN_DELAY = 4;
localparam integer SOLVE_SLACK = 13;
localparam integer K_CHIEN = (B_MAX - 1) + SYN_DELAY + (NSYN + 1) + SOLVE_SLACK + 2;
localparam integer CHIEN_PUSH = 4;
localparam integer FQ_BACKLOG = (2 * NSYN + 3) / 4 + 2;
localparam integer FORNEY_DELAY = 5;
localparam integer READ_LEAD = 2;
localparam integer LATENCY = K_CHIEN + CHIEN_PUSH + FQ_BACKLOG + FORNEY_DELAY + READ_LEAD + 1;
localparam integer D_BYPASS = 4;
localparam integer ENC_LATENCY = (B_MAX + 3 > 10) ? B_MAX + 3 : 10;

// Delay-buffer rows and word schedule
// A row is held from its arrival for at most LATENCY cycles plus the beats of
// the one open word, and every word in flight has at least one row, so both
// stores need LATENCY + B_MAX + 1 entries (128 at full size, 64 at the formal
// size).
localparam integer ROW_W = acf_clog2(LATENCY + B_MAX + 1);
localparam integer ROWS = 1 << ROW_W;
localparam integer SEQ_W = ROW_W;
localparam integer WORDS = 1 << SEQ_W;

// Code word: n, t, limit, detect-only
localparam integer CD_N = 0;
localparam integer CD_T = CD_N + N_W;
localparam integer CD_LIM = CD_T + T_W;
localparam integer CD_DET = CD_LIM + T_W;
localparam integer CODE_W = CD_DET + 1;

// Word descriptor, built by ingress at word end
localparam integer WD_SEQ = 0;
localparam integer WD_VTS = WD_SEQ + SEQ_W;
localparam integer WD_K = WD_VTS + TS_W;
localparam integer WD_ROW = WD_K + BEAT_W;
localparam integer WD_N = WD_ROW + ROW_W;
localparam integer WD_T = WD_N + N_W;
localparam integer WD_LIM = WD_T + T_W;
localparam integer WD_DET = WD_LIM + T_W;
localparam integer WD_B = WD_DET + 1;
localparam integer WD_PAD = WD_B + BEAT_W;
localparam integer WD_CUT = WD_PAD + LANE_W;
localparam integer WD_F = WD_CUT + 1;
localparam integer WD_ITER = WD_F + F_W;
localparam integer WD_SLOT = WD_ITER + 1;
localparam integer WD_W = WD_SLOT + SLOT_W;

// Locator buffer entry: locator, high-part evaluator, BM length, solver verdict
localparam integer LB_LAM = 0;
localparam integer LB_OMG = LB_LAM + (NSYN + 1) * SYM_W;
localparam integer LB_LEN = LB_OMG + NSYN * SYM_W;
localparam integer LB_OK = LB_LEN + L_W;
localparam integer LB_W = LB_OK + 1;

// Forney queue entry pushed by the Chien unit, one per root
localparam integer FE_LANE = 0;
localparam integer FE_DEG = FE_LANE + LANE_W;
localparam integer FE_OMG = FE_DEG + N_W;
localparam integer FE_ODD = FE_OMG + SYM_W;
localparam integer FE_W = FE_ODD + SYM_W;

// Register block
localparam integer CNT_W = 48;
