// Proof harness: two link ends joined back to back at the formal size
module acf_link_formal_pair #(
    parameter integer LINE_W = 32,
    parameter integer FLIT_BEATS = 2,
    parameter integer SEQ_W = 4,
    parameter integer TX_FLITS = 4,
    parameter integer RX_FLITS = 4,
    parameter integer CRC_W = 8,
    parameter [63:0] CRC_POLY = 64'h07,
    parameter integer PROGRESS = 0,
    parameter integer PROGRESS_BOUND = 32,
    parameter integer PROGRESS_COVER = 28,
    parameter integer PROGRESS_TIMEOUT = 8,
    parameter integer CLEAN_BY = 32,
    parameter integer READY_FREE = 0
) (
    clk,
    a_tx_in_valid,
    b_tx_in_valid,
    a_line_ready,
    b_line_ready,
    ab_poison,
    ab_flip,
    ab_bit,
    ba_poison,
    ba_flip,
    ba_bit,
    a_sel_en,
    b_sel_en,
    a_replay_timeout,
    b_replay_timeout,
    a_req_timeout,
    b_req_timeout,
    clean_start,
    watch_index
);

  `include "acf_link_defs.vh"

  localparam integer INDEX_W = 8;
  localparam integer BIT_W = acf_link_clog2(LINE_W);
  localparam integer FLIT_INDEX_W = PAYLOAD_W / INDEX_W;
  localparam integer WAIT_W = 8;

  input logic clk;
  input logic a_tx_in_valid;
  input logic b_tx_in_valid;
  input logic a_line_ready;
  input logic b_line_ready;
  input logic ab_poison;
  input logic ab_flip;
  input logic [BIT_W-1:0] ab_bit;
  input logic ba_poison;
  input logic ba_flip;
  input logic [BIT_W-1:0] ba_bit;
  input logic a_sel_en;
  input logic b_sel_en;
  input logic [TIMER_W-1:0] a_replay_timeout;
  input logic [TIMER_W-1:0] b_replay_timeout;
  input logic [TIMER_W-1:0] a_req_timeout;
  input logic [TIMER_W-1:0] b_req_timeout;
  input logic clean_start;
  input logic [INDEX_W-1:0] watch_index;

  // Both ends leave reset together after the first cycle
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Ports of the two ends
  logic a_tx_in_ready;
  logic [LINE_W-1:0] a_tx_in_data;
  logic a_line_tx_valid;
  logic a_line_tx_sof;
  logic [LINE_W-1:0] a_line_tx_data;
  logic a_rx_out_valid;
  logic a_rx_out_sof;
  logic [OUT_W-1:0] a_rx_out_data;
  logic a_link_up;
  logic a_retrain_req;
  logic a_psel;
  logic a_penable;
  logic [11:0] a_paddr;
  logic [31:0] a_pwdata;
  logic [31:0] a_prdata;
  logic a_pready;
  logic a_pslverr;

  logic b_tx_in_ready;
  logic [LINE_W-1:0] b_tx_in_data;
  logic b_line_tx_valid;
  logic b_line_tx_sof;
  logic [LINE_W-1:0] b_line_tx_data;
  logic b_rx_out_valid;
  logic b_rx_out_sof;
  logic [OUT_W-1:0] b_rx_out_data;
  logic b_link_up;
  logic b_retrain_req;
  logic b_psel;
  logic b_penable;
  logic [11:0] b_paddr;
  logic [31:0] b_pwdata;
  logic [31:0] b_prdata;
  logic b_pready;
  logic b_pslverr;

  // Channels. A beat moves when the sender is valid and the line ready, and
  // the channel may poison it or flip one of its bits. Two such faults in
  // one flit of 64 bits are still caught by the CRC-8.
  logic clean;
  logic ab_valid;
  logic ba_valid;
  logic [LINE_W-1:0] ab_data;
  logic [LINE_W-1:0] ba_data;

  assign ab_valid = a_line_tx_valid && a_line_ready;
  assign ba_valid = b_line_tx_valid && b_line_ready;
  assign ab_data = a_line_tx_data ^ (ab_flip ? LINE_W'(1) << ab_bit : '0);
  assign ba_data = b_line_tx_data ^ (ba_flip ? LINE_W'(1) << ba_bit : '0);

  acf_link #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_a (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(a_tx_in_valid),
      .tx_in_ready(a_tx_in_ready),
      .tx_in_data(a_tx_in_data),
      .line_tx_valid(a_line_tx_valid),
      .line_tx_ready(a_line_ready),
      .line_tx_sof(a_line_tx_sof),
      .line_tx_data(a_line_tx_data),
      .line_rx_valid(ba_valid),
      .line_rx_sof(b_line_tx_sof),
      .line_rx_data(ba_data),
      .line_rx_poison(ba_poison),
      .rx_out_valid(a_rx_out_valid),
      .rx_out_sof(a_rx_out_sof),
      .rx_out_data(a_rx_out_data),
      .link_up(a_link_up),
      .retrain_req(a_retrain_req),
      .psel(a_psel),
      .penable(a_penable),
      .pwrite(1'b1),
      .paddr(a_paddr),
      .pwdata(a_pwdata),
      .pstrb(4'hF),
      .pprot(3'd0),
      .prdata(a_prdata),
      .pready(a_pready),
      .pslverr(a_pslverr)
  );

  acf_link #(
      .LINE_W(LINE_W),
      .FLIT_BEATS(FLIT_BEATS),
      .SEQ_W(SEQ_W),
      .TX_FLITS(TX_FLITS),
      .RX_FLITS(RX_FLITS),
      .CRC_W(CRC_W),
      .CRC_POLY(CRC_POLY)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_valid(b_tx_in_valid),
      .tx_in_ready(b_tx_in_ready),
      .tx_in_data(b_tx_in_data),
      .line_tx_valid(b_line_tx_valid),
      .line_tx_ready(b_line_ready),
      .line_tx_sof(b_line_tx_sof),
      .line_tx_data(b_line_tx_data),
      .line_rx_valid(ab_valid),
      .line_rx_sof(a_line_tx_sof),
      .line_rx_data(ab_data),
      .line_rx_poison(ab_poison),
      .rx_out_valid(b_rx_out_valid),
      .rx_out_sof(b_rx_out_sof),
      .rx_out_data(b_rx_out_data),
      .link_up(b_link_up),
      .retrain_req(b_retrain_req),
      .psel(b_psel),
      .penable(b_penable),
      .pwrite(1'b1),
      .paddr(b_paddr),
      .pwdata(b_pwdata),
      .pstrb(4'hF),
      .pprot(3'd0),
      .prdata(b_prdata),
      .pready(b_pready),
      .pslverr(b_pslverr)
  );

  // Configuration, one value per end for the whole run
  logic [TIMER_W-1:0] a_replay_timeout_q;
  logic [TIMER_W-1:0] b_replay_timeout_q;
  logic [TIMER_W-1:0] a_req_timeout_q;
  logic [TIMER_W-1:0] b_req_timeout_q;
  logic a_sel_en_q;
  logic b_sel_en_q;
  logic [INDEX_W-1:0] watch_index_q;
  logic started;

  always @(posedge clk) begin
    a_replay_timeout_q <= a_replay_timeout;
    b_replay_timeout_q <= b_replay_timeout;
    a_req_timeout_q <= a_req_timeout;
    b_req_timeout_q <= b_req_timeout;
    a_sel_en_q <= a_sel_en;
    b_sel_en_q <= b_sel_en;
    watch_index_q <= watch_index;
    started <= 1'b1;
  end

  initial started = 1'b0;

  always @* begin
    if (started) begin
      assume (a_replay_timeout == a_replay_timeout_q);
      assume (b_replay_timeout == b_replay_timeout_q);
      assume (a_req_timeout == a_req_timeout_q);
      assume (b_req_timeout == b_req_timeout_q);
      assume (a_sel_en == a_sel_en_q);
      assume (b_sel_en == b_sel_en_q);
      assume (watch_index == watch_index_q);
    end
    if (PROGRESS != 0) begin
      assume (a_replay_timeout == PROGRESS_TIMEOUT);
      assume (b_replay_timeout == PROGRESS_TIMEOUT);
      assume (a_req_timeout == PROGRESS_TIMEOUT);
      assume (b_req_timeout == PROGRESS_TIMEOUT);
    end
  end

  // Register writes after reset. The hold-off goes to zero first: both
  // lines are empty at reset here, so no flit from an earlier start can
  // arrive, and the handshake fits the bound.
  localparam integer WRITES = 4;
  localparam integer STEP_W = 4;

  logic [STEP_W-1:0] apb_step;
  logic [1:0] apb_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_step  <= '0;
      apb_phase <= '0;
    end else if (apb_step != WRITES) begin
      if (apb_phase == 2'd2) begin
        apb_phase <= '0;
        apb_step  <= apb_step + 1'b1;
      end else begin
        apb_phase <= apb_phase + 1'b1;
      end
    end
  end

  function automatic logic [43:0] apb_write(input logic [STEP_W-1:0] step,
                                            input logic [TIMER_W-1:0] replay_timeout,
                                            input logic [TIMER_W-1:0] req_timeout,
                                            input logic sel_en);
    case (step)
      0: return {12'h01C, 32'd0};
      1: return {12'h010, 16'd0, replay_timeout};
      2: return {12'h018, 16'd0, req_timeout};
      default: return {12'h008, 31'd0, sel_en};
    endcase
  endfunction

  assign a_psel = rst_n && (apb_step != WRITES);
  assign a_penable = apb_phase != 2'd0;
  assign {a_paddr, a_pwdata} = apb_write(apb_step, a_replay_timeout, a_req_timeout, a_sel_en);
  assign b_psel = a_psel;
  assign b_penable = a_penable;
  assign {b_paddr, b_pwdata} = apb_write(apb_step, b_replay_timeout, b_req_timeout, b_sel_en);

  // Protocol transmit ports. Each flit carries its own index, repeated over
  // the payload bits, and the header and CRC fields are left zero.
  logic [INDEX_W-1:0] a_taken;
  logic [INDEX_W-1:0] b_taken;
  logic [BEAT_W-1:0] a_beat;
  logic [BEAT_W-1:0] b_beat;

  function automatic logic [FLIT_W-1:0] flit_of(input logic [INDEX_W-1:0] index);
    logic [FLIT_W-1:0] flit;
    flit = '0;
    for (int i = 0; i < FLIT_INDEX_W; i++) flit[HDR_W+i*INDEX_W+:INDEX_W] = index;
    return flit;
  endfunction

  function automatic logic [LINE_W-1:0] beat_of(input logic [BEAT_W-1:0] beat,
                                                input logic [INDEX_W-1:0] index);
    logic [FLIT_W-1:0] flit;
    flit = flit_of(index);
    return flit[beat*LINE_W+:LINE_W];
  endfunction

  assign a_tx_in_data = beat_of(a_beat, a_taken);
  assign b_tx_in_data = beat_of(b_beat, b_taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_taken <= '0;
      b_taken <= '0;
      a_beat  <= '0;
      b_beat  <= '0;
    end else begin
      if (a_tx_in_valid && a_tx_in_ready) begin
        a_beat <= a_beat + 1'b1;
        if (a_beat == BEAT_W'(FLIT_BEATS - 1)) a_taken <= a_taken + 1'b1;
      end
      if (b_tx_in_valid && b_tx_in_ready) begin
        b_beat <= b_beat + 1'b1;
        if (b_beat == BEAT_W'(FLIT_BEATS - 1)) b_taken <= b_taken + 1'b1;
      end
    end
  end

  // Delivery counts, and the flits released by each transmit half
  logic [INDEX_W-1:0] a_delivered;
  logic [INDEX_W-1:0] b_delivered;
  logic [INDEX_W-1:0] a_released;
  logic [INDEX_W-1:0] b_released;
  logic [SEQ_W-1:0] a_base_q;
  logic [SEQ_W-1:0] b_base_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_delivered <= '0;
      b_delivered <= '0;
      a_released <= '0;
      b_released <= '0;
      a_base_q <= '0;
      b_base_q <= '0;
    end else begin
      if (a_rx_out_valid && a_rx_out_sof) a_delivered <= a_delivered + 1'b1;
      if (b_rx_out_valid && b_rx_out_sof) b_delivered <= b_delivered + 1'b1;
      a_released <= a_released + INDEX_W'(SEQ_W'(u_a.txb_base_seq - a_base_q));
      b_released <= b_released + INDEX_W'(SEQ_W'(u_b.txb_base_seq - b_base_q));
      a_base_q <= u_a.txb_base_seq;
      b_base_q <= u_b.txb_base_seq;
    end
  end

  // Flits released by one end but not yet delivered by the other must sit
  // valid in the other end's window
  function automatic logic held_by_peer(input logic [INDEX_W-1:0] released,
                                        input logic [INDEX_W-1:0] delivered,
                                        input logic [SEQ_W-1:0] d,
                                        input logic [RX_FLITS-1:0] valid);
    logic [INDEX_W-1:0] ahead;
    logic ok;
    ahead = released - delivered;
    ok = ahead <= RX_FLITS || (delivered - released) <= TX_FLITS;
    for (int j = 0; j < RX_FLITS; j++) begin
      logic [SEQ_W-1:0] seq;
      seq = d + SEQ_W'(j);
      if (ahead <= RX_FLITS && j < ahead && !valid[seq[RX_W-1:0]]) ok = 1'b0;
    end
    return ok;
  endfunction

  // CRC verdicts. The proof runs with the CRC state of both ends cut, and a
  // flit's CRC matches at its end exactly when no bit of it was flipped on
  // the line. The crc task proves that rule for one flipped bit per beat.
  logic ab_flip_s1;
  logic ba_flip_s1;
  logic ab_flip_flit;
  logic ba_flip_flit;
  logic ab_flip_s2;
  logic ba_flip_s2;

  always @(posedge clk) begin
    if (!rst_n) begin
      ab_flip_s1 <= 1'b0;
      ba_flip_s1 <= 1'b0;
    end else begin
      ab_flip_s1 <= ab_valid && ab_flip;
      ba_flip_s1 <= ba_valid && ba_flip;
    end

    if (u_b.u_rx_check.rxc_start_s1) ab_flip_flit <= ab_flip_s1;
    else if (u_b.u_rx_check.rxc_cont_s1) ab_flip_flit <= ab_flip_flit || ab_flip_s1;
    if (u_b.u_rx_check.rxc_last_s1) ab_flip_s2 <= ab_flip_flit || ab_flip_s1;
    else if (u_b.u_rx_check.rxc_cut_s1) ab_flip_s2 <= ab_flip_flit;

    if (u_a.u_rx_check.rxc_start_s1) ba_flip_flit <= ba_flip_s1;
    else if (u_a.u_rx_check.rxc_cont_s1) ba_flip_flit <= ba_flip_flit || ba_flip_s1;
    if (u_a.u_rx_check.rxc_last_s1) ba_flip_s2 <= ba_flip_flit || ba_flip_s1;
    else if (u_a.u_rx_check.rxc_cut_s1) ba_flip_s2 <= ba_flip_flit;
  end

  always @* begin
    if (u_b.u_rx_check.rxc_end_s2) begin
      assume (((u_b.u_rx_check.rxc_crc_s2 ^ {CRC_W{1'b1}}) == u_b.u_rx_check.rxc_crc_field_s2) ==
              !ab_flip_s2);
    end
    if (u_a.u_rx_check.rxc_end_s2) begin
      assume (((u_a.u_rx_check.rxc_crc_s2 ^ {CRC_W{1'b1}}) == u_a.u_rx_check.rxc_crc_field_s2) ==
              !ba_flip_s2);
    end
  end

  // Both lines stay ready unless READY_FREE is set, which only fits
  // shallow bounds
  always @* begin
    if (READY_FREE == 0) assume (a_line_ready && b_line_ready);
  end

  // Delivery in order, exactly once, bit-exact, and only of offered flits
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!b_rx_out_valid || b_rx_out_sof);
      assert (!b_rx_out_valid || b_rx_out_data == flit_of(b_delivered));
      assert (!b_rx_out_valid || b_delivered != a_taken);
      assert (held_by_peer(a_released, b_delivered, u_b.u_rx_order.rxo_d_q,
                           u_b.u_rx_order.rxo_valid_q));

      assert (!a_rx_out_valid || a_rx_out_sof);
      assert (!a_rx_out_valid || a_rx_out_data == flit_of(a_delivered));
      assert (!a_rx_out_valid || a_delivered != b_taken);
      assert (held_by_peer(b_released, a_delivered, u_a.u_rx_order.rxo_d_q,
                           u_a.u_rx_order.rxo_valid_q));

      assert (!u_a.rxo_ev_peer_restart && !u_a.rxo_ev_no_init);
      assert (!u_b.rxo_ev_peer_restart && !u_b.rxo_ev_no_init);
    end
  end

  // Reach: link start, deliveries at both ends, the window filled, and
  // deliveries after a bad flit and after a replay, so that the bound holds
  // traffic, faults and recovery
  logic b_bad_seen;
  logic a_replay_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_bad_seen <= 1'b0;
      a_replay_seen <= 1'b0;
    end else begin
      if (u_b.rxo_ev_bad) b_bad_seen <= 1'b1;
      if (u_a.sch_ev_replay) a_replay_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (a_link_up && b_link_up);
      cover (a_delivered == INDEX_W'(1));
      cover (b_delivered == INDEX_W'(TX_FLITS));
      cover (b_bad_seen && b_rx_out_valid);
      cover (a_replay_seen && b_rx_out_valid);
    end
  end

  // Progress runs: the lines turn clean at clean_start, or at cycle CLEAN_BY
  // at the latest, and stay ready. The flit with the chosen index must then
  // be delivered within PROGRESS_BOUND cycles of the latest of its offer,
  // the lines turning clean and both ends being up. Link start is bounded
  // by the reach covers instead.
  logic clean_q;
  logic [WAIT_W-1:0] cycle;
  logic [WAIT_W-1:0] b_wait;
  logic [WAIT_W-1:0] a_wait;
  logic b_watch_pending;
  logic a_watch_pending;
  logic both_up;

  assign clean = clean_q || clean_start;
  assign both_up = a_link_up && b_link_up;
  assign b_watch_pending = (INDEX_W'(a_taken - watch_index) - 1'b1) < INDEX_W'(a_taken - b_delivered);
  assign a_watch_pending = (INDEX_W'(b_taken - watch_index) - 1'b1) < INDEX_W'(b_taken - a_delivered);

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_q <= 1'b0;
      cycle   <= '0;
      b_wait  <= '0;
      a_wait  <= '0;
    end else begin
      clean_q <= clean;
      if (cycle != '1) cycle <= cycle + 1'b1;
      b_wait  <= (clean && both_up && b_watch_pending) ? b_wait + 1'b1 : '0;
      a_wait  <= (clean && both_up && a_watch_pending) ? a_wait + 1'b1 : '0;
    end
  end

  generate
    if (PROGRESS != 0) begin : g_progress
      always @* begin
        if (cycle >= CLEAN_BY) assume (clean);
        if (clean) begin
          assume (!ab_poison && !ab_flip && !ba_poison && !ba_flip);
          assume (a_line_ready && b_line_ready);
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (b_wait < PROGRESS_BOUND);
          assert (a_wait < PROGRESS_BOUND);
          cover (b_wait == PROGRESS_COVER);
        end
      end
    end
  endgenerate

endmodule
