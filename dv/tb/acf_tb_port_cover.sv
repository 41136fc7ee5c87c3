// Port-level cover points of the top level

`include "acf_tb_defs.svh"

module acf_tb_port_cover
  import acf_tb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rx_in_valid,
    input logic             rx_in_soc,
    input logic [LANES-1:0] rx_in_erase,
    input logic             rx_out_valid,
    input logic             rx_out_soc,
    input logic             tx_in_valid,
    input logic             tx_in_soc,
    input logic             tx_out_valid,
    input logic             tx_out_soc,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [     11:0] paddr,
    input logic [     31:0] pwdata,
    input logic [      3:0] pstrb,
    input logic             pready
);

  // Code registers as software sees them
  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int i = 0; i < 4; i++) if (strobe[i]) old[i*8+:8] = data[i*8+:8];
    return old;
  endfunction

  function automatic bit rx_legal(bit [31:0] value);
    int n, t, limit;
    n = int'(value[9:0]);
    t = int'(value[19:16]);
    limit = int'(value[27:24]);
    return t >= 1 && t <= T_MAX && n <= N_MAX && n > LANES * t && limit <= t &&
        (!value[31] || DETECT_EN);
  endfunction

  function automatic bit tx_legal(bit [31:0] value);
    int n, t;
    n = int'(value[9:0]);
    t = int'(value[19:16]);
    return t >= 1 && t <= T_MAX && n <= N_MAX && n > LANES * t;
  endfunction

  function automatic bit [31:0] rx_reset_code();
    bit [31:0] value;
    value = '0;
    value[9:0] = 10'(N_MAX);
    value[19:16] = 4'(T_MAX);
    value[27:24] = 4'(T_MAX);
    return value;
  endfunction

  function automatic bit [31:0] tx_reset_code();
    bit [31:0] value;
    value = rx_reset_code();
    value[27:24] = 4'h0;
    return value;
  endfunction

  localparam bit [31:0] RX_FIELDS = 32'h8F0F_03FF;
  localparam bit [31:0] TX_FIELDS = 32'h000F_03FF;

  longint cycle;
  bit rst_seen;
  bit [31:0] rx_register, rx_active, rx_pending;
  bit [31:0] tx_register, tx_active, tx_pending;
  bit rx_pending_valid, tx_pending_valid;

  // Receive framing
  bit rx_seen_soc;
  bit rx_in_word;
  int rx_beat;
  int rx_beats;
  int rx_n;
  int rx_erasures;
  longint rx_last_beat;

  // SOC cycles of the words that have not started to leave
  longint rx_flight[$];
  longint tx_flight[$];

  // Scenarios seen at the last edge
  bit [COVER_POINTS-1:0] seen;

  c_rx_code_change_full :
  cover property (@(posedge clk) seen[COVER_RX_CODE_CHANGE_FULL]);
  c_tx_code_change_busy :
  cover property (@(posedge clk) seen[COVER_TX_CODE_CHANGE_BUSY]);
  c_correct_to_detect :
  cover property (@(posedge clk) seen[COVER_CORRECT_TO_DETECT]);
  c_detect_to_correct :
  cover property (@(posedge clk) seen[COVER_DETECT_TO_CORRECT]);
  c_erasures_over_limit :
  cover property (@(posedge clk) seen[COVER_ERASURES_OVER_LIMIT]);
  c_pad_lane_erasure :
  cover property (@(posedge clk) seen[COVER_PAD_LANE_ERASURE]);
  c_reset_mid_word :
  cover property (@(posedge clk) seen[COVER_RESET_MID_WORD]);

  // The reset is sampled on the clock, so that the first reset cycle still
  // sees the words that were running.
  always @(posedge clk) begin
    bit apb_write, rx_soc, tx_soc, word_done, pad_flag;
    bit [31:0] rx_next, tx_next, written;
    int rx_flight_cycles, tx_flight_cycles, word_erasures;
    bit [COVER_POINTS-1:0] now;

    apb_write = psel && penable && pready && pwrite;
    rx_soc = rx_in_valid && rx_in_soc;
    tx_soc = tx_in_valid && tx_in_soc;
    rx_next = rx_pending_valid ? rx_pending : rx_active;
    tx_next = tx_pending_valid ? tx_pending : tx_active;
    rx_flight_cycles = (rx_flight.size() > 0) ? int'(cycle - rx_flight[0]) : 0;
    tx_flight_cycles = (tx_flight.size() > 0) ? int'(cycle - tx_flight[0]) : 0;

    // Beat that completes a word, its erasures and pad lanes
    word_done = rx_in_valid && !rx_in_soc && rx_in_word && rx_beat == rx_beats - 1;
    word_erasures = rx_erasures;
    pad_flag = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rx_beat * LANES + lane < rx_n) word_erasures += int'(rx_in_erase[lane]);
      else if (rx_in_erase[lane]) pad_flag = 1;
    end

    // Scenarios
    now = '0;
    now[COVER_RX_CODE_CHANGE_FULL] = rx_soc && rx_pending_valid && rx_pending != rx_active &&
        rx_flight_cycles >= LATENCY - 10;
    now[COVER_TX_CODE_CHANGE_BUSY] = ENCODER_EN && tx_soc && tx_pending_valid &&
        tx_pending != tx_active && tx_flight_cycles >= ENC_LATENCY - 10;
    now[COVER_CORRECT_TO_DETECT] = rx_soc && rx_seen_soc && !rx_active[31] && rx_next[31] &&
        cycle - rx_last_beat <= 2;
    now[COVER_DETECT_TO_CORRECT] = rx_soc && rx_seen_soc && rx_active[31] && !rx_next[31] &&
        cycle - rx_last_beat <= 2;
    now[COVER_ERASURES_OVER_LIMIT] = word_done && word_erasures == 2 * T_MAX + 1;
    now[COVER_PAD_LANE_ERASURE] = word_done && pad_flag;
    if (rst_n) now[COVER_RESET_MID_WORD] = 0;
    else begin
      now = '0;
      now[COVER_RESET_MID_WORD] = rst_seen && rx_in_word && rx_flight.size() >= 2;
    end
    for (int i = 0; i < COVER_POINTS; i++) if (now[i]) acf_port_cover::hit(i);
    seen <= now;

    cycle <= cycle + 1;
    rst_seen <= rst_n;
    if (!rst_n) begin
      rx_register <= rx_reset_code();
      rx_active <= rx_reset_code();
      rx_pending_valid <= 0;
      tx_register <= tx_reset_code();
      tx_active <= tx_reset_code();
      tx_pending_valid <= 0;
      rx_seen_soc <= 0;
      rx_in_word <= 0;
      rx_flight.delete();
      tx_flight.delete();
    end else begin

      // Words that start to leave
      if (rx_out_valid && rx_out_soc && rx_flight.size() > 0) void'(rx_flight.pop_front());
      if (tx_out_valid && tx_out_soc && tx_flight.size() > 0) void'(tx_flight.pop_front());

      // Receive words. Every beat but the last is full, because n > LANES * t.
      if (rx_soc) begin
        rx_seen_soc <= 1;
        rx_in_word <= 1;
        rx_beat <= 1;
        rx_beats <= (int'(rx_next[9:0]) + LANES - 1) / LANES;
        rx_n <= int'(rx_next[9:0]);
        rx_erasures <= $countones(rx_in_erase);
        rx_last_beat <= cycle;
        rx_flight.push_back(cycle);
        if (rx_pending_valid) rx_active <= rx_pending;
        rx_pending_valid <= 0;
      end else if (rx_in_valid && rx_in_word) begin
        rx_beat <= rx_beat + 1;
        rx_erasures <= rx_erasures + $countones(rx_in_erase);
        rx_last_beat <= cycle;
        if (word_done) rx_in_word <= 0;
      end

      // Transmit words
      if (tx_soc) begin
        if (ENCODER_EN) tx_flight.push_back(cycle);
        if (tx_pending_valid) tx_active <= tx_pending;
        tx_pending_valid <= 0;
      end

      // Code writes, after the SOC of this cycle has taken the old code
      if (apb_write && {paddr[11:2], 2'b00} == REG_RX_CODE) begin
        written = merge(rx_register, pwdata, pstrb) & RX_FIELDS;
        if (rx_legal(written)) begin
          rx_register <= written;
          rx_pending <= written;
          rx_pending_valid <= 1;
        end
      end
      if (apb_write && {paddr[11:2], 2'b00} == REG_TX_CODE) begin
        written = merge(tx_register, pwdata, pstrb) & TX_FIELDS;
        if (tx_legal(written)) begin
          tx_register <= written;
          tx_pending <= written;
          tx_pending_valid <= 1;
        end
      end
    end
  end

  final begin
    for (int i = 0; i < COVER_POINTS; i++)
    $display("port cover %-22s %0d", acf_port_cover::names[i], acf_port_cover::hits[i]);
  end

endmodule
