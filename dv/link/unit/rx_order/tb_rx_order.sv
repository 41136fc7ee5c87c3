// Unit testbench of the link receive order unit against a cycle model of the window
module tb_rx_order;

`ifdef TB_SMALL
  localparam integer LINE_W = 32;
  localparam integer FLIT_BEATS = 2;
  localparam integer SEQ_W = 4;
  localparam integer TX_FLITS = 4;
  localparam integer RX_FLITS = 4;
  localparam integer CRC_W = 8;
  localparam [63:0] CRC_POLY = 64'h07;
`else
  localparam integer LINE_W = 320;
  localparam integer FLIT_BEATS = 8;
  localparam integer SEQ_W = 10;
  localparam integer TX_FLITS = 128;
  localparam integer RX_FLITS = 64;
  localparam integer CRC_W = 64;
  localparam [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
`endif

  `include "acf_link_defs.vh"

  localparam int N = SEQ_NUMS;
  localparam int RX = RX_FLITS;
  localparam int TX = TX_FLITS;
  localparam int ROWS = ROWS_PER_FLIT;
  localparam int LOOKAHEAD = 3;
  localparam int MAX_ERRORS = 20;

  localparam int BIT_DELIVERED = 0;
  localparam int BIT_BAD = 1;
  localparam int BIT_DUP = 2;
  localparam int BIT_IGNORED = 3;
  localparam int BIT_PAST = 4;
  localparam int BIT_PEER_RESTART = 5;
  localparam int BIT_NO_INIT = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rxc_gate_valid;
  logic [SEQ_W-1:0] rxc_gate_seq;
  logic rxo_gate_ok;
  logic rxc_wr_valid;
  logic [RX_ROW_W-1:0] rxc_wr_row;
  logic [OUT_W-1:0] rxc_wr_data;
  logic rxc_res_valid;
  logic [RES_W-1:0] rxc_res;
  logic rx_out_valid;
  logic rx_out_sof;
  logic [OUT_W-1:0] rx_out_data;
  logic [SEQ_W-1:0] rxo_ack;
  logic rxo_req_valid;
  logic rxo_req_kind;
  logic [SEQ_W-1:0] rxo_req_seq;
  logic sch_req_taken;
  logic rxo_link_up;
  logic rxo_init_seen;
  logic rxo_peer_ack_valid;
  logic [SEQ_W-1:0] rxo_peer_ack;
  logic rxo_peer_req_valid;
  logic rxo_peer_req_kind;
  logic [SEQ_W-1:0] rxo_peer_req_seq;
  logic cfg_sel_en;
  logic [TIMER_W-1:0] cfg_req_timeout;
  logic [TIMER_W-1:0] cfg_init_holdoff;
  logic rxo_ev_delivered;
  logic rxo_ev_bad;
  logic rxo_ev_dup;
  logic rxo_ev_ignored;
  logic rxo_ev_past;
  logic rxo_ev_peer_restart;
  logic rxo_ev_no_init;

  always #5 clk = ~clk;

  acf_link_rx_order #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rxc_gate_valid(rxc_gate_valid),
      .rxc_gate_seq(rxc_gate_seq),
      .rxo_gate_ok(rxo_gate_ok),
      .rxc_wr_valid(rxc_wr_valid),
      .rxc_wr_row(rxc_wr_row),
      .rxc_wr_data(rxc_wr_data),
      .rxc_res_valid(rxc_res_valid),
      .rxc_res(rxc_res),
      .rx_out_valid(rx_out_valid),
      .rx_out_sof(rx_out_sof),
      .rx_out_data(rx_out_data),
      .rxo_ack(rxo_ack),
      .rxo_req_valid(rxo_req_valid),
      .rxo_req_kind(rxo_req_kind),
      .rxo_req_seq(rxo_req_seq),
      .sch_req_taken(sch_req_taken),
      .rxo_link_up(rxo_link_up),
      .rxo_init_seen(rxo_init_seen),
      .rxo_peer_ack_valid(rxo_peer_ack_valid),
      .rxo_peer_ack(rxo_peer_ack),
      .rxo_peer_req_valid(rxo_peer_req_valid),
      .rxo_peer_req_kind(rxo_peer_req_kind),
      .rxo_peer_req_seq(rxo_peer_req_seq),
      .cfg_sel_en(cfg_sel_en),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_init_holdoff(cfg_init_holdoff),
      .rxo_ev_delivered(rxo_ev_delivered),
      .rxo_ev_bad(rxo_ev_bad),
      .rxo_ev_dup(rxo_ev_dup),
      .rxo_ev_ignored(rxo_ev_ignored),
      .rxo_ev_past(rxo_ev_past),
      .rxo_ev_peer_restart(rxo_ev_peer_restart),
      .rxo_ev_no_init(rxo_ev_no_init)
  );

  // Flits on the line, as the receive check unit sees them
  typedef struct {
    int kind;
    int seq;
    int abs;
    bit good;
    int beats;
    bit init_bit;
    int ack;
    bit req_valid;
    bit req_kind;
    int req_seq;
    bit gate_valid;
    int gate_seq;
    bit written;
    int gslot;
    int last_port;
  } flit_t;

  typedef struct {
    bit valid;
    bit kind;
    int seq;
    bit is_h;
  } req_t;

  typedef struct {
    bit sof;
    int abs;
    int row;
  } out_t;

  typedef struct {
    bit valid;
    int ack;
    bit req_valid;
    bit req_kind;
    int req_seq;
  } peer_t;

  typedef struct {
    int d;
    int h;
    bit valid[RX];
  } win_t;

  typedef struct {
    int due;
    req_t req;
  } peer_req_t;

  flit_t flits[$];
  int gate_at[int];
  int res_at[int];
  int wr_id_at[int];
  int wr_k_at[int];
  int line_cyc;
  int pending_cut;

  // Window model
  int m_d;
  int m_h;
  int m_d_abs;
  bit m_valid[RX];
  bit m_claimed[RX];
  bit m_req[RX];
  int m_slot_abs[RX];
  bit m_h_due;
  bit m_gbn_due;
  bit m_gbn_armed;
  int m_count;
  bit m_init_seen;
  bit m_up;
  int m_reset_end;
  bit m_hold_over;
  bit m_busy;
  int m_row;
  int m_busy_abs;

  out_t exp_out[int];
  int decided_at[int];
  int decided_id[int];
  bit [6:0] exp_ev[int];
  peer_t exp_peer[int];
  int exp_ack[int];
  req_t exp_req[int];

  // Stimulus driven for the current cycle
  int cyc;
  bit cur_gate;
  int cur_gate_id;
  bit cur_res;
  int cur_res_id;
  bit cur_take;
  int last_take;

  // Peer transmitter model
  int peer_base;
  int peer_next;
  int peer_sel[$];
  int peer_gbn;
  int peer_gbn_start;
  int peer_idle;
  peer_req_t peer_inbox[$];
  int peer_rtt;
  int peer_timeout;
  bit peer_on;
  int pct_bad;
  int pct_lose;
  int pct_dup;
  int pct_gap;
  int pct_nop;
  int pct_garbage;
  int pct_init;
  int pct_take;
  int pct_offer;

  // Configuration of the next cycle, chosen before the model step because
  // the request shown two cycles on reads it
  bit cfg_sel_en_next;
  int cfg_timeout_next;

  // Results and coverage
  int checks;
  int errors;
  int delivered;
  int max_latency;
  int lat_samples;
  int cov_gate_claimed;
  int cov_gate_released;
  int cov_gate_outside;
  int cov_gate_valid;
  int cov_ahead;
  int cov_past;
  int cov_nop_past;
  int cov_gbn_blocked;
  int cov_expiry;
  int cov_dup;
  int cov_bad_written;
  int cov_h_req;
  int cov_gbn_taken;
  int cov_sel_taken;
  int cov_full;
  int cov_ignored;
  int cov_wrap;
  int cov_held;
  int cov_peer_restart;
  int cov_no_init;
  int cov_init_up;
  bit checking;
  int seed;
  int reset_end;

  // Retrain events as the unit shows them, for the directed cases
  int dut_peer_restarts = 0;
  int dut_no_inits = 0;

  always @(posedge clk) begin
    if (rst_n && rxo_ev_peer_restart === 1'b1) dut_peer_restarts++;
    if (rst_n && rxo_ev_no_init === 1'b1) dut_no_inits++;
  end

  function automatic int md(int value);
    md = ((value % N) + N) % N;
  endfunction

  function automatic logic [OUT_W-1:0] row_data(int abs, int row);
    logic [OUT_W-1:0] value;
    for (int w = 0; w < OUT_W / 32; w++) begin
      int unsigned x;
      x = abs * 32'h9E37_79B1 + row * 32'h85EB_CA6B + w * 32'hC2B2_AE35 + 32'h0123_4567;
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      value[w*32+:32] = x;
    end
    return value;
  endfunction

  function automatic logic [OUT_W-1:0] row_noise();
    logic [OUT_W-1:0] value;
    for (int w = 0; w < OUT_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= MAX_ERRORS) $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // Window views
  function automatic win_t window_now();
    win_t w;
    w.d = m_d;
    w.h = m_h;
    for (int i = 0; i < RX; i++) w.valid[i] = m_valid[i];
    return w;
  endfunction

  function automatic int first_hole(win_t w);
    int span;
    span = md(w.h - w.d);
    for (int j = 0; j < span; j++) if (!w.valid[md(w.d + j) % RX]) return j;
    return -1;
  endfunction

  function automatic int ack_of(win_t w);
    int j;
    j = first_hole(w);
    return (j >= 0) ? md(w.d + j - 1) : md(w.h - 1);
  endfunction

  function automatic req_t choose(win_t w, bit requested[RX], bit h_due, bit gbn_due,
                                  bit gbn_armed, bit sel_en);
    req_t r;
    int span;
    int hole;
    int pick;
    int gbn_seq;
    span = md(w.h - w.d);
    hole = -1;
    pick = -1;
    for (int j = 0; j < span; j++) begin
      int slot;
      slot = md(w.d + j) % RX;
      if (!w.valid[slot]) begin
        if (hole < 0) hole = j;
        if (pick < 0 && !requested[slot]) pick = j;
      end
    end
    gbn_seq = (hole >= 0) ? md(w.d + hole) : w.h;
    r = '{valid: 1'b0, kind: 1'b0, seq: 0, is_h: 1'b0};
    if (gbn_due) r = '{valid: 1'b1, kind: REQ_GO_BACK, seq: gbn_seq, is_h: 1'b0};
    else if (sel_en && h_due) r = '{valid: 1'b1, kind: REQ_SELECTIVE, seq: w.h, is_h: 1'b1};
    else if (sel_en && pick >= 0)
      r = '{valid: 1'b1, kind: REQ_SELECTIVE, seq: md(w.d + pick), is_h: 1'b0};
    else if (!sel_en && gbn_armed && (h_due || pick >= 0))
      r = '{valid: 1'b1, kind: REQ_GO_BACK, seq: gbn_seq, is_h: 1'b0};
    return r;
  endfunction

  task automatic model_reset();
    m_d = 0;
    m_h = 0;
    m_d_abs = 0;
    for (int i = 0; i < RX; i++) begin
      m_valid[i] = 1'b0;
      m_claimed[i] = 1'b0;
      m_req[i] = 1'b0;
      m_slot_abs[i] = -1;
    end
    m_h_due = 1'b0;
    m_gbn_due = 1'b0;
    m_gbn_armed = 1'b1;
    m_count = 0;
    m_init_seen = 1'b0;
    m_up = 1'b0;
    m_reset_end = -1;
    m_hold_over = 1'b0;
    m_busy = 1'b0;
    m_row = 0;
    exp_out.delete();
    exp_ev.delete();
    decided_at.delete();
    decided_id.delete();
    exp_peer.delete();
    exp_req.delete();
    gate_at.delete();
    res_at.delete();
    wr_id_at.delete();
    wr_k_at.delete();
    pending_cut = -1;
    exp_ack[cyc+1] = N - 1;
    exp_ack[cyc+2] = N - 1;
    cur_gate = 1'b0;
    cur_res = 1'b0;
    cur_take = 1'b0;
    last_take = -10;
    peer_base = 0;
    peer_next = 0;
    peer_sel.delete();
    peer_gbn = -1;
    peer_gbn_start = -1;
    peer_idle = 0;
    peer_inbox.delete();
  endtask

  // One cycle of the model: check what the unit showed in cycle c, then
  // step the window state to c + 1
  task automatic model_step();
    int c;
    flit_t f;
    win_t w;
    int span;
    int hole;
    bit any_hole;
    bit n_valid[RX];
    bit n_claimed[RX];
    bit n_req[RX];
    bit mark[RX];
    int n_d;
    int n_h;
    bit n_h_due;
    bit n_gbn_due;
    bit n_gbn_armed;
    int n_count;
    bit n_init_seen;
    bit n_up;
    bit h_set;
    bit past_event;
    bit take_h;
    bit take_gbn;
    bit expire;
    bit ack_moved;
    bit running;
    bit holding;
    bit [6:0] ev;
    int limit;
    out_t o;
    req_t r;
    peer_t p;

    c = cyc;
    w = window_now();

    // Hold-off: a result in cycle c is of a flit whose last beat was at the
    // port in c - 3, held off while that is within INIT_HOLDOFF cycles of
    // the end of reset, cycle m_reset_end
    if (m_reset_end < 0) m_reset_end = c;
    holding = !m_hold_over && (c - 3 - m_reset_end < int'(cfg_init_holdoff));
    if (!holding) m_hold_over = 1'b1;

    span = md(m_h - m_d);
    hole = first_hole(w);
    any_hole = hole >= 0;
    for (int i = 0; i < RX; i++) begin
      n_valid[i] = m_valid[i];
      n_claimed[i] = m_claimed[i];
      mark[i] = 1'b0;
    end
    n_d = m_d;
    n_h = m_h;
    n_init_seen = m_init_seen;
    n_up = m_up;
    h_set = 1'b0;
    past_event = 1'b0;
    take_h = 1'b0;
    take_gbn = 1'b0;
    ev = 7'd0;

    // Outputs of this cycle
    if (exp_out.exists(c)) begin
      o = exp_out[c];
      check(rx_out_valid === 1'b1, $sformatf("rx_out_valid low, flit %0d row %0d due", o.abs, o.row));
      check(rx_out_sof === o.sof, "rx_out_sof");
      check(rx_out_data === row_data(o.abs, o.row),
            $sformatf("rx_out_data of flit %0d row %0d", o.abs, o.row));
      exp_out.delete(c);
    end else begin
      check(rx_out_valid === 1'b0, "rx_out_valid without a delivery");
    end
    begin
      bit [6:0] seen;
      bit [6:0] want;
      seen = {rxo_ev_no_init, rxo_ev_peer_restart, rxo_ev_past, rxo_ev_ignored, rxo_ev_dup,
              rxo_ev_bad, rxo_ev_delivered};
      want = exp_ev.exists(c) ? exp_ev[c] : 7'd0;
      check(seen === want, $sformatf("events %b, expected %b", seen, want));
      exp_ev.delete(c);
    end
    if (exp_peer.exists(c)) begin
      p = exp_peer[c];
      check(rxo_peer_ack_valid === 1'b1 && rxo_peer_ack === p.ack[SEQ_W-1:0] &&
                rxo_peer_req_valid === p.req_valid &&
                (!p.req_valid || (rxo_peer_req_kind === p.req_kind &&
                                  rxo_peer_req_seq === p.req_seq[SEQ_W-1:0])),
            "peer ack or request forwarded wrong");
      exp_peer.delete(c);
    end else begin
      check(rxo_peer_ack_valid === 1'b0 && rxo_peer_req_valid === 1'b0,
            "peer pulse without a good header");
    end
    check(rxo_link_up === m_up && rxo_init_seen === m_init_seen, "link up or INIT seen");
    check(rxo_ack === exp_ack[c][SEQ_W-1:0],
          $sformatf("ack %0d, expected %0d", rxo_ack, exp_ack[c]));
    r = '{valid: 1'b0, kind: 1'b0, seq: 0, is_h: 1'b0};
    if (exp_req.exists(c)) r = exp_req[c];
    check(rxo_req_valid === r.valid &&
              (!r.valid || (rxo_req_kind === r.kind && rxo_req_seq === r.seq[SEQ_W-1:0])),
          $sformatf("request %0b/%0b/%0d, expected %0b/%0b/%0d", rxo_req_valid, rxo_req_kind,
                    rxo_req_seq, r.valid, r.kind, r.seq));

    // Write gate
    if (cur_gate) begin
      bit ok;
      int g;
      int slot;
      g = flits[cur_gate_id].gate_seq;
      slot = g % RX;
      ok = m_init_seen && md(g - m_d) < RX && !m_valid[slot] && !m_claimed[slot];
      if (m_init_seen && md(g - m_d) < RX) begin
        if (m_claimed[slot] && cur_res && !flits[cur_res_id].good && flits[cur_res_id].written &&
            flits[cur_res_id].gslot == slot)
          cov_gate_released++;
        if (m_claimed[slot]) cov_gate_claimed++;
        else if (m_valid[slot]) cov_gate_valid++;
      end else if (m_init_seen) begin
        cov_gate_outside++;
      end
      check(rxo_gate_ok === ok, $sformatf("gate of seq %0d: %0b, expected %0b", g, rxo_gate_ok, ok));
      flits[cur_gate_id].written = ok;
      flits[cur_gate_id].gslot = slot;
      if (ok) n_claimed[slot] = 1'b1;
    end else begin
      check(rxo_gate_ok === 1'b0, "gate answer without a gate request");
    end

    // Flit decision
    if (cur_res) begin
      f = flits[cur_res_id];
      check(f.last_port == c - 3, "model: result out of step with the flit's last beat");
      if (!f.good) begin
        ev[BIT_BAD] = 1'b1;
        if (f.written) begin
          n_claimed[f.gslot] = 1'b0;
          cov_bad_written++;
        end
        if (m_up && !any_hole && span < RX && !m_req[m_h%RX]) h_set = 1'b1;
      end else begin
        bit handle;
        handle = 1'b0;
        if (holding) begin
          ev[BIT_IGNORED] = 1'b1;
          cov_held++;
        end else if (!m_init_seen) begin
          if (f.kind == TYPE_INIT) begin
            n_init_seen = 1'b1;
            if (f.init_bit) n_up = 1'b1;
          end else begin
            ev[BIT_IGNORED] = 1'b1;
            cov_ignored++;
            // The peer sends these only after our INIT, so it was not reset
            if (f.kind == TYPE_PAYLOAD || f.kind == TYPE_NOP) begin
              ev[BIT_NO_INIT] = 1'b1;
              cov_no_init++;
            end
          end
        end else if (!m_up) begin
          if (f.kind == TYPE_INIT) begin
            if (f.init_bit) n_up = 1'b1;
          end else if (f.kind == TYPE_PAYLOAD || f.kind == TYPE_NOP) begin
            n_up = 1'b1;
            handle = 1'b1;
          end
        end else begin
          if (f.kind == TYPE_INIT) begin
            ev[BIT_IGNORED] = 1'b1;
            cov_ignored++;
            // The seen bit clears only at the peer's reset
            if (!f.init_bit) begin
              ev[BIT_PEER_RESTART] = 1'b1;
              cov_peer_restart++;
            end else begin
              cov_init_up++;
            end
          end else if (f.kind == TYPE_PAYLOAD || f.kind == TYPE_NOP) begin
            handle = 1'b1;
          end
        end
        if (handle) begin
          int s;
          int sd;
          s = f.seq;
          sd = md(s - m_d);
          p = '{valid: 1'b1, ack: f.ack, req_valid: f.req_valid, req_kind: f.req_kind,
                req_seq: f.req_seq};
          exp_peer[c+1] = p;
          if (f.kind == TYPE_PAYLOAD) begin
            if (f.written) begin
              check(f.gslot == s % RX, "written flit decided on another slot");
              n_valid[f.gslot] = 1'b1;
              n_claimed[f.gslot] = 1'b0;
              m_slot_abs[f.gslot] = f.abs;
              if (sd == 0) begin
                decided_at[f.abs] = c;
                decided_id[f.abs] = cur_res_id;
              end
              if (sd >= span) n_h = md(s + 1);
            end else if (sd >= N - TX || sd < span) begin
              ev[BIT_DUP] = 1'b1;
              cov_dup++;
            end else if (sd < RX) begin
              ev[BIT_PAST] = 1'b1;
              n_h = md(s + 1);
              cov_ahead++;
            end else begin
              ev[BIT_PAST] = 1'b1;
              n_h = md(m_d + RX);
              past_event = 1'b1;
              cov_past++;
            end
          end else begin
            if (sd <= RX && sd > span) begin
              n_h = s;
            end else if (sd > RX && sd < N - TX) begin
              n_h = md(m_d + RX);
              past_event = 1'b1;
              cov_nop_past++;
            end
          end
        end
      end
    end
    if (n_h != m_h && md(n_h - m_d) == RX) cov_full++;
    if (past_event && !m_gbn_armed) cov_gbn_blocked++;

    // Delivery
    for (int i = 0; i < RX; i++) n_req[i] = m_req[i];
    if (m_busy) begin
      exp_out[c+2] = '{sof: 1'b0, abs: m_busy_abs, row: m_row};
      m_row++;
      if (m_row == ROWS) m_busy = 1'b0;
    end else if (m_valid[m_d%RX]) begin
      int slot;
      slot = m_d % RX;
      check(m_slot_abs[slot] == m_d_abs, "model: slot D holds another flit");
      exp_out[c+2] = '{sof: 1'b1, abs: m_d_abs, row: 0};
      exp_ev[c+2] = 7'd1 << BIT_DELIVERED;
      if (decided_at.exists(m_d_abs)) begin
        if (decided_at[m_d_abs] == c - 1) begin
          int latency;
          latency = c + 2 - flits[decided_id[m_d_abs]].last_port;
          lat_samples++;
          if (latency > max_latency) max_latency = latency;
          check(latency <= 6, $sformatf("flit %0d in order took %0d cycles", m_d_abs, latency));
        end
        decided_at.delete(m_d_abs);
        decided_id.delete(m_d_abs);
      end
      n_valid[slot] = 1'b0;
      n_d = md(m_d + 1);
      if (ROWS > 1) begin
        m_busy = 1'b1;
        m_row = 1;
        m_busy_abs = m_d_abs;
      end
      m_d_abs++;
      delivered++;
      if (m_d == N - 1) cov_wrap++;
    end

    // Request taken
    if (cur_take) begin
      r = '{valid: 1'b0, kind: 1'b0, seq: 0, is_h: 1'b0};
      if (exp_req.exists(c)) r = exp_req[c];
      check(r.valid, "testbench took a request that was not due");
      if (r.valid) begin
        peer_inbox.push_back('{due: c + peer_rtt, req: r});
        if (r.kind == REQ_GO_BACK) begin
          take_gbn = 1'b1;
          cov_gbn_taken++;
          for (int j = 0; j < span; j++) if (!m_valid[md(m_d + j) % RX]) mark[md(m_d + j) % RX] = 1'b1;
          if (!any_hole && span < RX) mark[m_h%RX] = 1'b1;
        end else begin
          int sd;
          cov_sel_taken++;
          if (r.is_h) begin
            take_h = 1'b1;
            cov_h_req++;
          end
          sd = md(r.seq - m_d);
          if (sd <= span && sd < RX) mark[r.seq%RX] = 1'b1;
        end
      end
    end

    // Re-request timer
    limit = (cfg_req_timeout == 0) ? 1 : int'(cfg_req_timeout);
    ack_moved = exp_ack.exists(c - 1) && exp_ack[c] != exp_ack[c-1];
    running = any_hole || !m_gbn_armed;
    expire = running && !ack_moved && (m_count + 1 >= limit);
    n_count = expire ? 0 : ack_moved ? 0 : running ? m_count + 1 : 0;
    if (expire) cov_expiry++;

    // Request state
    n_h_due = m_h_due;
    if (take_h || take_gbn || n_h != m_h) n_h_due = 1'b0;
    if (h_set) n_h_due = 1'b1;
    n_gbn_due = m_gbn_due;
    n_gbn_armed = m_gbn_armed;
    if (expire) n_gbn_armed = 1'b1;
    if (past_event && m_gbn_armed) begin
      n_gbn_due = 1'b1;
      n_gbn_armed = 1'b0;
    end
    if (take_gbn) begin
      n_gbn_due = 1'b0;
      n_gbn_armed = 1'b0;
    end
    for (int i = 0; i < RX; i++) n_req[i] = (expire ? 1'b0 : m_req[i]) | mark[i];
    if (n_d != m_d) n_req[m_d%RX] = 1'b0;

    if (ev != 0) exp_ev[c+1] = (exp_ev.exists(c + 1) ? exp_ev[c+1] : 7'd0) | ev;

    // Ack and request shown two cycles on
    exp_ack[c+2] = ack_of(w);
    exp_req[c+2] = choose(w, n_req, n_h_due, n_gbn_due, n_gbn_armed, cfg_sel_en_next);

    // Commit
    for (int i = 0; i < RX; i++) begin
      m_valid[i] = n_valid[i];
      m_claimed[i] = n_claimed[i];
      m_req[i] = n_req[i];
    end
    m_d = n_d;
    m_h = n_h;
    m_h_due = n_h_due;
    m_gbn_due = n_gbn_due;
    m_gbn_armed = n_gbn_armed;
    m_count = n_count;
    m_init_seen = n_init_seen;
    m_up = n_up;
    check(md(m_h - m_d) <= RX, "model: H past D + RX_FLITS");
    exp_ack.delete(c - 2);
    exp_req.delete(c);
  endtask

  // Drive the receive check side for cycle c + 1
  task automatic drive_next();
    int n;
    n = cyc + 1;
    cur_gate = 1'b0;
    cur_res = 1'b0;
    cur_take = 1'b0;
    rxc_gate_valid <= 1'b0;
    rxc_gate_seq <= $urandom;
    rxc_wr_valid <= 1'b0;
    rxc_wr_row <= $urandom;
    rxc_wr_data <= row_noise();
    rxc_res_valid <= 1'b0;
    rxc_res <= $urandom;
    sch_req_taken <= 1'b0;
    if (gate_at.exists(n)) begin
      flit_t f;
      f = flits[gate_at[n]];
      if (f.gate_valid) begin
        cur_gate = 1'b1;
        cur_gate_id = gate_at[n];
        rxc_gate_valid <= 1'b1;
        rxc_gate_seq <= f.gate_seq[SEQ_W-1:0];
      end
      gate_at.delete(n);
    end
    if (wr_id_at.exists(n)) begin
      flit_t f;
      int k;
      f = flits[wr_id_at[n]];
      k = wr_k_at[n];
      if (f.written) begin
        rxc_wr_valid <= 1'b1;
        rxc_wr_row <= RX_ROW_W'(f.gslot * ROWS + k);
        rxc_wr_data <= f.good ? row_data(f.abs, k) : row_noise();
      end
      wr_id_at.delete(n);
      wr_k_at.delete(n);
    end
    if (res_at.exists(n)) begin
      flit_t f;
      logic [RES_W-1:0] res;
      f = flits[res_at[n]];
      cur_res = 1'b1;
      cur_res_id = res_at[n];
      for (int b = 0; b < RES_W; b++) res[b] = $urandom_range(1);
      res[RES_GOOD] = f.good;
      res[RES_WRITTEN] = f.written;
      if (f.good) begin
        res[RES_TYPE+:HDR_TYPE_W] = f.kind[HDR_TYPE_W-1:0];
        res[RES_INIT_SEEN] = f.init_bit;
        res[RES_REQ_VALID] = f.req_valid;
        res[RES_REQ_KIND] = f.req_kind;
        res[RES_SEQ+:SEQ_W] = f.seq[SEQ_W-1:0];
        res[RES_ACK+:SEQ_W] = f.ack[SEQ_W-1:0];
        res[RES_REQ_SEQ+:SEQ_W] = f.req_seq[SEQ_W-1:0];
      end
      rxc_res_valid <= 1'b1;
      rxc_res <= res;
      res_at.delete(n);
    end
    if (m_up && exp_req.exists(n) && exp_req[n].valid && n - last_take >= 2 &&
        $urandom_range(99) < pct_take) begin
      cur_take = 1'b1;
      last_take = n;
      sch_req_taken <= 1'b1;
    end
    cfg_sel_en <= cfg_sel_en_next;
    cfg_req_timeout <= TIMER_W'(cfg_timeout_next);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      rxc_gate_valid <= 1'b0;
      rxc_wr_valid <= 1'b0;
      rxc_res_valid <= 1'b0;
      sch_req_taken <= 1'b0;
      cfg_sel_en <= cfg_sel_en_next;
      cfg_req_timeout <= TIMER_W'(cfg_timeout_next);
      if (checking) begin
        check(rx_out_valid === 1'b0 && rxo_link_up === 1'b0 && rxo_req_valid === 1'b0 &&
                  rxo_peer_ack_valid === 1'b0 && rxo_ev_delivered === 1'b0 &&
                  rxo_ev_bad === 1'b0 && rxo_ev_dup === 1'b0 && rxo_ev_ignored === 1'b0 &&
                  rxo_ev_past === 1'b0 && rxo_ev_peer_restart === 1'b0 &&
                  rxo_ev_no_init === 1'b0,
              "outputs not low in reset");
      end
    end else begin
      model_step();
      drive_next();
    end
    cyc <= cyc + 1;
  end

  // Line stimulus
  task automatic send(flit_t f, int gap_before, int gap_inside_pct);
    int port;
    int id;
    id = flits.size();
    if (line_cyc < cyc + 2) line_cyc = cyc + 2;
    port = line_cyc + gap_before;
    if (pending_cut >= 0) begin
      flits[pending_cut].last_port = port;
      res_at[port+3] = pending_cut;
      pending_cut = -1;
    end
    f.written = 1'b0;
    f.gslot = 0;
    for (int b = 0; b < f.beats; b++) begin
      if (b > 0) port = port + 1 + ((gap_inside_pct > 0 && $urandom_range(99) < gap_inside_pct) ?
                                   $urandom_range(1, 3) : 0);
      if (b == 0) gate_at[port+1] = id;
      if (b % 2 == 1) begin
        wr_id_at[port+2] = id;
        wr_k_at[port+2] = b / 2;
      end
    end
    f.last_port = port;
    line_cyc = port + 1;
    flits.push_back(f);
    if (f.beats == FLIT_BEATS) res_at[port+3] = id;
    else pending_cut = id;
  endtask

  function automatic flit_t make(int kind, int seq, int abs, bit good);
    flit_t f;
    f.kind = kind;
    f.seq = md(seq);
    f.abs = abs;
    f.good = good;
    f.beats = FLIT_BEATS;
    f.init_bit = 1'b0;
    f.ack = $urandom_range(N - 1);
    f.req_valid = $urandom_range(1);
    f.req_kind = $urandom_range(1);
    f.req_seq = $urandom_range(N - 1);
    f.gate_valid = kind == TYPE_PAYLOAD;
    f.gate_seq = md(seq);
    f.written = 1'b0;
    f.gslot = 0;
    f.last_port = 0;
    return f;
  endfunction

  // A bad copy: its header may be corrupt too, and it may be cut short
  function automatic flit_t spoil(flit_t f);
    f.good = 1'b0;
    if ($urandom_range(99) < 40) begin
      f.gate_valid = $urandom_range(1);
      f.gate_seq = $urandom_range(N - 1);
    end
    if ($urandom_range(99) < 30) f.beats = $urandom_range(1, FLIT_BEATS - 1);
    return f;
  endfunction

  task automatic send_payload(int abs, bit good, int gap_before);
    flit_t f;
    f = make(TYPE_PAYLOAD, abs, abs, 1'b1);
    if (!good) f = spoil(f);
    if (abs >= peer_next) peer_next = abs + 1;
    send(f, gap_before, 0);
  endtask

  // A copy whose CRC fails elsewhere, so its header still reaches the gate
  task automatic send_corrupt_body(int abs, int gap_before);
    flit_t f;
    f = make(TYPE_PAYLOAD, abs, abs, 1'b0);
    if (abs >= peer_next) peer_next = abs + 1;
    send(f, gap_before, 0);
  endtask

  task automatic send_nop(int seq, bit good, int gap_before);
    flit_t f;
    f = make(TYPE_NOP, seq, -1, 1'b1);
    if (!good) f = spoil(f);
    send(f, gap_before, 0);
  endtask

  task automatic send_init(bit init_bit, bit good, int gap_before);
    flit_t f;
    f = make(TYPE_INIT, 0, -1, 1'b1);
    f.init_bit = init_bit;
    f.ack = N - 1;
    f.req_valid = 1'b0;
    if (!good) f = spoil(f);
    send(f, gap_before, 0);
  endtask

  // A cut flit needs a following SOF to end it
  task automatic flush_cut();
    if (pending_cut >= 0) send_nop(peer_next, 1'b0, 0);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_line();
    flush_cut();
    while (line_cyc > cyc - 8) @(negedge clk);
  endtask

  // Peer transmitter: follows the acks and requests of the unit, with losses
  task automatic peer_sync();
    int next_abs;
    int ack_next;
    if (!exp_ack.exists(cyc)) return;
    ack_next = md(exp_ack[cyc] + 1);
    next_abs = peer_base + md(ack_next - peer_base);
    if (next_abs > peer_base && next_abs <= peer_next) begin
      peer_base = next_abs;
      peer_idle = 0;
    end else begin
      peer_idle++;
    end
    while (peer_inbox.size() > 0 && peer_inbox[0].due <= cyc) begin
      req_t r;
      int abs;
      r = peer_inbox.pop_front().req;
      abs = peer_base + md(r.seq - peer_base);
      if (abs >= peer_next) continue;
      if (r.kind == REQ_GO_BACK) begin
        if (!(peer_gbn >= 0 && peer_gbn_start == abs)) begin
          peer_sel.delete();
          peer_gbn = abs;
          peer_gbn_start = abs;
        end
      end else if (peer_sel.size() < REQ_DEPTH) begin
        peer_sel.push_back(abs);
      end
    end
    if (peer_idle > peer_timeout && peer_next > peer_base) begin
      peer_sel.delete();
      peer_gbn = peer_base;
      peer_gbn_start = peer_base;
      peer_idle = 0;
    end
  endtask

  task automatic peer_slot();
    int abs;
    int gap;
    bit good;
    flit_t f;
    abs = -1;
    gap = ($urandom_range(99) < pct_gap) ? $urandom_range(1, 6) : 0;
    while (peer_sel.size() > 0 && abs < 0) begin
      int a;
      a = peer_sel.pop_front();
      if (a >= peer_base && a < peer_next) abs = a;
    end
    if (abs < 0 && peer_gbn >= 0) begin
      if (peer_gbn < peer_base) peer_gbn = peer_base;
      if (peer_gbn < peer_next) begin
        abs = peer_gbn;
        peer_gbn++;
      end
      if (peer_gbn >= peer_next) peer_gbn = -1;
    end
    if (abs < 0 && peer_next - peer_base < TX && $urandom_range(99) < pct_offer) begin
      abs = peer_next;
      peer_next++;
      if ($urandom_range(99) < pct_lose) return;
    end
    if (abs >= 0 && $urandom_range(99) < pct_nop) begin
      // The slot goes to a NOP and the flit follows in a later one
      if (abs == peer_next - 1 && peer_gbn < 0) begin
        peer_next--;
      end else begin
        peer_sel.push_front(abs);
      end
      abs = -1;
    end
    if (abs < 0 && peer_next > peer_base && $urandom_range(99) < pct_dup)
      abs = $urandom_range(peer_base, peer_next - 1);
    good = $urandom_range(99) >= pct_bad;
    if ($urandom_range(99) < pct_garbage) begin
      f = make($urandom_range(3), $urandom_range(N - 1), -1, 1'b0);
      f = spoil(f);
      f.gate_valid = $urandom_range(1);
      send(f, gap, pct_gap);
    end else if ($urandom_range(999) < pct_init) begin
      f = make(TYPE_INIT, 0, -1, good);
      f.init_bit = $urandom_range(1);
      if (!good) f = spoil(f);
      send(f, gap, pct_gap);
    end else if (abs >= 0) begin
      f = make(TYPE_PAYLOAD, abs, abs, 1'b1);
      if (!good) f = spoil(f);
      send(f, gap, pct_gap);
    end else begin
      f = make(TYPE_NOP, peer_next, -1, 1'b1);
      if (!good) f = spoil(f);
      send(f, gap, pct_gap);
    end
  endtask

  task automatic run_peer(int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      peer_sync();
      if (peer_on && line_cyc < cyc + LOOKAHEAD) peer_slot();
    end
  endtask

  // Clean traffic until every flit the peer sent has been delivered
  task automatic drain(int limit);
    int saved_bad;
    int saved_lose;
    int saved_garbage;
    int saved_init;
    int saved_offer;
    int start;
    saved_bad = pct_bad;
    saved_lose = pct_lose;
    saved_garbage = pct_garbage;
    saved_init = pct_init;
    saved_offer = pct_offer;
    pct_offer = 0;
    pct_bad = 0;
    pct_lose = 0;
    pct_garbage = 0;
    pct_init = 0;
    peer_on = 1'b1;
    start = cyc;
    while ((m_d_abs < peer_next || pending_cut >= 0) && cyc - start < limit) run_peer(1);
    check(m_d_abs >= peer_next, $sformatf("drain: %0d of %0d flits delivered", m_d_abs, peer_next));
    pct_bad = saved_bad;
    pct_lose = saved_lose;
    pct_garbage = saved_garbage;
    pct_init = saved_init;
    pct_offer = saved_offer;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    flush_cut();
    wait_cycles(3);
    rst_n = 1'b1;
    reset_end = cyc;
    line_cyc = cyc + 4;
  endtask

  // A flit whose last beat reaches the port in cycle last
  task automatic send_ending_at(flit_t f, int last);
    int first;
    flush_cut();
    if (line_cyc < cyc + 2) line_cyc = cyc + 2;
    first = last - (FLIT_BEATS - 1);
    check(first >= line_cyc, $sformatf("directed flit cannot end in cycle %0d", last));
    if (first < line_cyc) return;
    send(f, first - line_cyc, 0);
    check(flits[flits.size()-1].last_port == last, "directed flit placed wrong");
  endtask

  task automatic start_link(bit with_bit);
    send_init(1'b0, 1'b1, 0);
    if (with_bit) send_init(1'b1, 1'b1, 0);
    else send_nop(0, 1'b1, 0);
    wait_line();
  endtask

  task automatic defaults();
    pct_bad = 0;
    pct_lose = 0;
    pct_dup = 0;
    pct_gap = 0;
    pct_nop = 0;
    pct_garbage = 0;
    pct_init = 0;
    pct_take = 100;
    pct_offer = 100;
    peer_rtt = 4;
    peer_timeout = 40 * FLIT_BEATS;
    cfg_sel_en_next = 1'b1;
    cfg_timeout_next = 30 * FLIT_BEATS;
    cfg_init_holdoff = '0;
    peer_on = 1'b0;
  endtask

  // Directed cases
  task automatic case_link_start();
    int count_start;
    $display("tb_rx_order: case link start");
    defaults();
    // The first three old flits end within the hold-off
    cfg_init_holdoff = TIMER_W'(3 * FLIT_BEATS + 4);
    do_reset();
    // Old flits of the line ahead of the first INIT, good and bad
    for (int i = 0; i < 6; i++) begin
      flit_t f;
      f = make((i % 2) ? TYPE_NOP : TYPE_PAYLOAD, $urandom_range(N - 1), -1, 1'b1);
      if (i == 3) f = spoil(f);
      send(f, 0, 0);
    end
    send_init(1'b0, 1'b0, 0);
    count_start = cov_ignored;
    send_init(1'b0, 1'b1, 1);
    send_init(1'b0, 1'b1, 0);
    send_nop(0, 1'b1, 0);
    send_payload(0, 1'b1, 0);
    send_init(1'b1, 1'b1, 0);
    wait_line();
    check(m_up, "link start: not up");
    check(cov_ignored >= count_start, "link start: no flit ignored");
    drain(4000);
    // The INIT with its bit set brings the link up by itself
    cfg_init_holdoff = '0;
    do_reset();
    send_init(1'b1, 1'b1, 0);
    send_payload(0, 1'b1, 0);
    wait_line();
    check(m_up, "link start with INIT seen: not up");
    drain(4000);
  endtask

  // Reset of one end alone as the unit sees it. Every kind of good flit ends
  // one cycle inside the hold-off and then exactly at its end. After that,
  // payload flits and NOPs before the first INIT, INITs before link up, and
  // INITs with and without the seen bit after it.
  task automatic case_one_end_reset();
    int holdoff;
    int restarts;
    int no_inits;
    int held;
    flit_t f;
    $display("tb_rx_order: case reset of one end alone");
    holdoff = 3 * FLIT_BEATS + 5;
    for (int kind = 0; kind <= TYPE_INIT; kind++) begin
      for (int past = 0; past < 2; past++) begin
        defaults();
        cfg_init_holdoff = TIMER_W'(holdoff);
        do_reset();
        restarts = dut_peer_restarts;
        no_inits = dut_no_inits;
        held = cov_held;
        f = make(kind, $urandom_range(N - 1), -1, 1'b1);
        f.init_bit = $urandom_range(1);
        send_ending_at(f, reset_end + holdoff - 1 + past);
        wait_line();
        check(m_reset_end == reset_end, "end of reset seen in another cycle by the model");
        check(cov_held - held == 1 - past, $sformatf("hold-off: type %0d ending %0d cycles after reset",
                                                     kind, holdoff - 1 + past));
        check(dut_no_inits - no_inits ==
                  ((past && (kind == TYPE_PAYLOAD || kind == TYPE_NOP)) ? 1 : 0),
              $sformatf("NO_INIT events for type %0d ending %0d cycles after reset", kind,
                        holdoff - 1 + past));
        check(rxo_init_seen === (past && kind == TYPE_INIT), "INIT seen at the hold-off boundary");
        check(dut_peer_restarts == restarts, "PEER_RESTART before link up");
      end
    end

    // Old traffic within the hold-off, then the peer's traffic without an INIT
    defaults();
    holdoff = 4 * FLIT_BEATS + 4;
    cfg_init_holdoff = TIMER_W'(holdoff);
    do_reset();
    restarts = dut_peer_restarts;
    no_inits = dut_no_inits;
    send(make(TYPE_PAYLOAD, 7, -1, 1'b1), 0, 0);
    send(make(TYPE_NOP, 8, -1, 1'b1), 0, 0);
    send_ending_at(make(TYPE_NOP, 8, -1, 1'b1), reset_end + holdoff + FLIT_BEATS);
    wait_line();
    check(dut_no_inits - no_inits == 1, "NO_INIT: NOP after the hold-off");
    // A later write of the hold-off does not start it again
    cfg_init_holdoff = '1;
    send(make(TYPE_PAYLOAD, 8, -1, 1'b1), 0, 0);
    send(make(TYPE_NOP, 9, -1, 1'b0), 0, 0);
    f = make(0, 3, -1, 1'b1);
    send(f, 0, 0);
    wait_line();
    check(dut_no_inits - no_inits == 2, "NO_INIT: payload flit after the hold-off");

    // INITs without the seen bit before link up change nothing
    send_init(1'b0, 1'b1, 0);
    send_init(1'b0, 1'b1, 0);
    send(f, 0, 0);
    send_nop(0, 1'b1, 0);
    wait_line();
    check(m_up && rxo_link_up === 1'b1, "one end reset: link not up after INIT and NOP");
    check(dut_no_inits - no_inits == 2, "NO_INIT after the first INIT");
    check(dut_peer_restarts == restarts, "PEER_RESTART before link up");

    // After link up
    send_payload(0, 1'b1, 0);
    send_init(1'b1, 1'b1, 0);
    wait_line();
    check(dut_peer_restarts == restarts, "PEER_RESTART on an INIT with its seen bit set");
    send_init(1'b0, 1'b0, 0);
    send_payload(1, 1'b1, 0);
    wait_line();
    check(dut_peer_restarts == restarts, "PEER_RESTART on a bad INIT");
    send_init(1'b0, 1'b1, 0);
    send_payload(2, 1'b1, 0);
    send_init(1'b0, 1'b1, 0);
    wait_line();
    check(dut_peer_restarts - restarts == 2, "PEER_RESTART on INITs without the seen bit");
    check(dut_no_inits - no_inits == 2, "NO_INIT after link up");
    drain(4000);
  endtask

  // L1: the same flit twice in back-to-back slots, one copy bad. With a gap
  // of one cycle the second gate meets the bad decision of the first copy.
  task automatic case_second_copy(bit first_bad, int gap);
    int count_start;
    int release_start;
    $display("tb_rx_order: case second copy, %s copy bad, gap %0d", first_bad ? "first" : "second",
             gap);
    defaults();
    do_reset();
    start_link(1'b1);
    send_payload(0, 1'b0, 0);
    wait_cycles(20);
    send_payload(1, 1'b1, 0);
    wait_cycles(20);
    count_start = cov_gate_claimed;
    release_start = cov_gate_released;
    if (first_bad) begin
      send_corrupt_body(0, 0);
      send_payload(0, 1'b1, gap);
    end else begin
      send_payload(0, 1'b1, 0);
      send_corrupt_body(0, gap);
    end
    send_payload(2, 1'b1, 0);
    wait_line();
    check(cov_gate_claimed > count_start, "second copy: slot was not found claimed");
    if (first_bad && gap == 1)
      check(cov_gate_released > release_start, "second copy: gate did not meet the bad decision");
    drain(8000);
  endtask

  // L2: a flit that enters the window while it arrives, during a drain
  task automatic case_enters_window();
    int count_start;
    $display("tb_rx_order: case flit enters the window while it arrives");
    defaults();
    do_reset();
    start_link(1'b1);
    peer_next = 1;
    for (int s = 1; s < RX; s++) send_payload(s, 1'b1, 0);
    wait_line();
    count_start = cov_ahead;
    send_payload(0, 1'b1, 0);
    send_payload(RX, 1'b1, 0);
    send_payload(RX + 1, 1'b1, 0);
    wait_line();
    check(cov_ahead > count_start, "enters window: flit was not discarded ahead of H");
    drain(8000);
  endtask

  // L4 and L7: flits and NOPs past the window, H clamped, one go-back-N per
  // timer expiry
  task automatic case_past_window();
    int count_start;
    int gbn_start;
    $display("tb_rx_order: case past window");
    defaults();
    cfg_timeout_next = 200 * FLIT_BEATS;
    do_reset();
    start_link(1'b1);
    peer_next = 1;
    for (int s = 1; s < RX; s++) send_payload(s, 1'b1, 0);
    count_start = cov_past + cov_nop_past;
    gbn_start = cov_gbn_taken;
    for (int s = RX; s < RX + TX - 1 && md(s) == s; s++) send_payload(s, 1'b1, 0);
    send_nop(RX + TX, 1'b1, 0);
    send_payload(RX + 1, 1'b1, 0);
    send_nop(RX + TX, 1'b1, 0);
    wait_line();
    wait_cycles(20);
    check(cov_past + cov_nop_past > count_start, "past window: nothing past the window");
    check(cov_gbn_taken - gbn_start == 1,
          $sformatf("past window: %0d go-back-N requests", cov_gbn_taken - gbn_start));
    peer_next = RX + TX;
    cfg_timeout_next = 20 * FLIT_BEATS;
    drain(20000);
  endtask

  // A bad flit with a corrupt header claims some slot and must free it
  task automatic case_bad_claim();
    flit_t f;
    $display("tb_rx_order: case bad flit claims a slot");
    defaults();
    do_reset();
    start_link(1'b1);
    peer_next = 0;
    f = make(TYPE_PAYLOAD, 1, -1, 1'b0);
    f.gate_valid = 1'b1;
    f.gate_seq = 1;
    send(f, 0, 0);
    send_payload(0, 1'b1, 0);
    send_payload(1, 1'b1, 0);
    f = make(TYPE_PAYLOAD, 3, -1, 1'b0);
    f.gate_valid = 1'b1;
    f.gate_seq = 3 % N;
    f.beats = 1;
    send(f, 0, 0);
    send_payload(2, 1'b1, 0);
    send_payload(3, 1'b1, 0);
    wait_line();
    drain(8000);
  endtask

  // Selective replay off: holes are asked for by go-back-N only
  task automatic case_sel_off();
    $display("tb_rx_order: case selective requests off");
    defaults();
    cfg_sel_en_next = 1'b0;
    do_reset();
    start_link(1'b1);
    pct_lose = 15;
    pct_bad = 10;
    peer_on = 1'b1;
    run_peer(3000);
    drain(40000);
    cfg_sel_en_next = 1'b1;
  endtask

  task automatic random_phase(int count, int bad, int lose, int dup, int gap, int nop, int garbage,
                              int init, int take, int offer, int timeout, int rtt);
    pct_bad = bad;
    pct_lose = lose;
    pct_dup = dup;
    pct_gap = gap;
    pct_nop = nop;
    pct_garbage = garbage;
    pct_init = init;
    pct_take = take;
    pct_offer = offer;
    cfg_timeout_next = timeout;
    peer_rtt = rtt;
    peer_on = 1'b1;
    for (int i = 0; i < count; i += 100) begin
      if ($urandom_range(99) < 3) cfg_sel_en_next = !cfg_sel_en_next;
      run_peer(100);
    end
  endtask

  task automatic case_random(int count);
    $display("tb_rx_order: random traffic, %0d cycles a phase", count);
    defaults();
    do_reset();
    start_link($urandom_range(1));
    random_phase(count, 5, 5, 5, 10, 10, 2, 5, 60, 90, 20 * FLIT_BEATS, 6 * FLIT_BEATS);
    random_phase(count, 20, 10, 10, 20, 5, 5, 10, 30, 100, 8 * FLIT_BEATS, 2 * FLIT_BEATS);
    random_phase(count, 1, 1, 2, 0, 0, 0, 0, 100, 100, 0, 1);
    random_phase(count, 30, 20, 20, 40, 20, 10, 20, 80, 70, 3, 10 * FLIT_BEATS);
    drain(50000);
    // A long round trip fills the window behind each hole
    peer_timeout = 3 * RX * FLIT_BEATS;
    random_phase(count, 3, 3, 2, 0, 0, 0, 0, 100, 100, 2 * RX * FLIT_BEATS, RX * FLIT_BEATS);
    drain(50000);
    peer_timeout = 40 * FLIT_BEATS;
    // Reset under traffic, then start again
    random_phase(count / 4, 10, 10, 10, 10, 10, 5, 5, 50, 100, 10 * FLIT_BEATS, 4 * FLIT_BEATS);
    do_reset();
    defaults();
    start_link($urandom_range(1));
    random_phase(count, 8, 8, 8, 10, 10, 2, 2, 50, 100, 16 * FLIT_BEATS, 5 * FLIT_BEATS);
    drain(50000);
  endtask

  initial begin
    int cycles_random;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles_random)) cycles_random = 20000;
    checks = 0;
    errors = 0;
    checking = 1'b0;
    cyc = 0;
    line_cyc = 0;
    defaults();
    rxc_gate_valid = 1'b0;
    rxc_gate_seq = '0;
    rxc_wr_valid = 1'b0;
    rxc_wr_row = '0;
    rxc_wr_data = '0;
    rxc_res_valid = 1'b0;
    rxc_res = '0;
    sch_req_taken = 1'b0;
    cfg_sel_en = 1'b1;
    cfg_req_timeout = '0;
    repeat (3) @(negedge clk);
    checking = 1'b1;
    rst_n = 1'b1;

    case_link_start();
    case_one_end_reset();
    case_second_copy(1'b0, 0);
    case_second_copy(1'b1, 0);
    case_second_copy(1'b1, 1);
    case_enters_window();
    case_past_window();
    case_bad_claim();
    case_sel_off();
    case_random(cycles_random);
    wait_cycles(20);

    $display("tb_rx_order: %0d flits delivered, max in-order latency %0d cycles (%0d samples)",
             delivered, max_latency, lat_samples);
    $display("tb_rx_order: gate refused claimed %0d (%0d released that cycle) valid %0d outside %0d",
             cov_gate_claimed, cov_gate_released, cov_gate_valid, cov_gate_outside);
    $display("tb_rx_order: ahead %0d past %0d nop past %0d full %0d gbn blocked %0d", cov_ahead,
             cov_past, cov_nop_past, cov_full, cov_gbn_blocked);
    $display("tb_rx_order: dup %0d ignored %0d bad written %0d expiries %0d wraps %0d", cov_dup,
             cov_ignored, cov_bad_written, cov_expiry, cov_wrap);
    $display("tb_rx_order: requests taken sel %0d (H %0d) gbn %0d", cov_sel_taken, cov_h_req,
             cov_gbn_taken);
    $display("tb_rx_order: held off %0d, peer restart %0d, no INIT %0d, INIT seen after up %0d",
             cov_held, cov_peer_restart, cov_no_init, cov_init_up);
    check(cov_gate_claimed > 0 && cov_gate_outside > 0 && cov_ahead > 0 && cov_dup > 0 &&
              cov_bad_written > 0 && cov_expiry > 0 && cov_h_req > 0 && cov_gbn_taken > 0 &&
              cov_full > 0 && cov_wrap > 0 && cov_held > 0 && cov_peer_restart > 0 &&
              cov_no_init > 0 && cov_init_up > 0,
          "a case of the window was never reached");
    if (errors > 0) $error("tb_rx_order: %0d checks failed", errors);
    $display("tb_rx_order: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
