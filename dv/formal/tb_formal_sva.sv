// Random traffic through the receive units at the formal size, with the formal properties bound
module tb_formal_sva;

  localparam int SYM_W = 4;
  localparam int LANES = 4;
  localparam int T_MAX = 2;
  localparam int N_MAX = 15;
  localparam int FIELD_POLY = 'h13;
  localparam int DATA_W = SYM_W * LANES;
  localparam int N_W = 4;
  localparam int T_W = 2;
  localparam int CODE_W = N_W + 2 * T_W + 1;
  localparam int L_W = 3;
  localparam int BITCNT_W = 5;
  localparam int F_W = 3;
  localparam int DRAIN = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rx_in_valid = 1'b0;
  logic rx_in_soc = 1'b0;
  logic [DATA_W-1:0] rx_in_data = '0;
  logic [LANES-1:0] rx_in_erase = '0;
  logic reg_rx_pend_valid = 1'b0;
  logic [CODE_W-1:0] reg_rx_pend_code = '0;
  logic ing_code_take;
  logic rx_out_valid;
  logic rx_out_soc;
  logic [DATA_W-1:0] rx_out_data;
  logic rx_out_poison;
  logic rx_sts_valid;
  logic rx_sts_uncorr;
  logic rx_sts_detect;
  logic rx_sts_cut;
  logic [L_W-1:0] rx_sts_symbols;
  logic [BITCNT_W-1:0] rx_sts_bits;
  logic [F_W-1:0] rx_sts_erasures;

  always #5 clk = ~clk;

  acf_rx #(
      .SYM_W(SYM_W),
      .LANES(LANES),
      .T_MAX(T_MAX),
      .N_MAX(N_MAX),
      .FIELD_POLY(FIELD_POLY)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_in_valid(rx_in_valid),
      .rx_in_soc(rx_in_soc),
      .rx_in_data(rx_in_data),
      .rx_in_erase(rx_in_erase),
      .reg_rx_pend_valid(reg_rx_pend_valid),
      .reg_rx_pend_code(reg_rx_pend_code),
      .ing_code_take(ing_code_take),
      .ing_code_active(),
      .ing_ts_now(),
      .ing_stray_s1(),
      .rx_out_valid(rx_out_valid),
      .rx_out_soc(rx_out_soc),
      .rx_out_data(rx_out_data),
      .rx_out_poison(rx_out_poison),
      .rx_sts_valid(rx_sts_valid),
      .rx_sts_uncorr(rx_sts_uncorr),
      .rx_sts_detect(rx_sts_detect),
      .rx_sts_cut(rx_sts_cut),
      .rx_sts_symbols(rx_sts_symbols),
      .rx_sts_bits(rx_sts_bits),
      .rx_sts_erasures(rx_sts_erasures)
  );

  function automatic logic [CODE_W-1:0] random_code();
    int unsigned t = 1 + $urandom_range(T_MAX - 1);
    int unsigned n = $urandom_range(N_MAX, LANES * t + 1);
    logic [CODE_W-1:0] code = '0;
    code[0+:N_W] = N_W'(n);
    code[N_W+:T_W] = T_W'(t);
    code[N_W+T_W+:T_W] = T_W'($urandom_range(t));
    code[N_W+2*T_W] = ($urandom_range(3) == 0);
    return code;
  endfunction

  // Code writes, held pending until a SOC takes them as the register block
  // does. A write may replace a pending code in any cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      reg_rx_pend_valid <= 1'b0;
    end else if ($urandom_range(7) == 0) begin
      reg_rx_pend_valid <= 1'b1;
      reg_rx_pend_code <= random_code();
    end else if (ing_code_take) begin
      reg_rx_pend_valid <= 1'b0;
    end
  end

  // Traffic with gaps, cuts, stray beats and erasures
  int unsigned cycles;
  int unsigned reset_at;
  int unsigned beats_left;
  int unsigned active_beats;
  int unsigned pending_beats;
  int unsigned erase_rate;

  task automatic drive_beat(input logic soc);
    rx_in_valid <= 1'b1;
    rx_in_soc <= soc;
    rx_in_data <= DATA_W'($urandom);
    for (int lane = 0; lane < LANES; lane++) begin
      rx_in_erase[lane] <= erase_rate != 0 && $urandom_range(erase_rate) == 0;
    end
  endtask

  task automatic start_word();
    if (reg_rx_pend_valid) active_beats = (int'(reg_rx_pend_code[0+:N_W]) + LANES - 1) / LANES;
    erase_rate = ($urandom_range(2) == 0) ? $urandom_range(6, 2) : 0;
    beats_left = active_beats - 1;
    drive_beat(1'b1);
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    reset_at = cycles / 2 + $urandom_range(100);
    active_beats = (N_MAX + LANES - 1) / LANES;
    beats_left = 0;
    erase_rate = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      rx_in_valid <= 1'b0;
      rx_in_soc <= 1'b0;
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        beats_left = 0;
        active_beats = (N_MAX + LANES - 1) / LANES;
      end else begin
        rst_n <= 1'b1;
        if ($urandom_range(9) != 0) begin
          if (beats_left != 0 && $urandom_range(40) == 0) start_word();
          else if (beats_left != 0) begin
            beats_left--;
            drive_beat(1'b0);
          end else if ($urandom_range(30) == 0) drive_beat(1'b0);
          else start_word();
        end
      end
    end

    // Finish the open word, then let the pipeline drain
    while (beats_left != 0) begin
      @(posedge clk);
      beats_left--;
      drive_beat(1'b0);
    end
    @(posedge clk);
    rx_in_valid <= 1'b0;
    rx_in_soc <= 1'b0;
    repeat (DRAIN) @(posedge clk);
    finish_run();
  end

  task automatic finish_run();
    int unsigned passed = u_rx.u_rx_chk.checks + u_rx.u_solver.u_solver_sva.checks;
    int unsigned failed = u_rx.u_rx_chk.failures + u_rx.u_solver.u_solver_sva.failures;
    if (u_rx.u_rx_chk.sts_word != u_rx.u_rx_chk.in_ended) begin
      $error("%0d words in, %0d statuses out after draining", u_rx.u_rx_chk.in_ended, u_rx.u_rx_chk.sts_word);
      failed++;
    end
    if (u_rx.u_rx_chk.checks == 0 || u_rx.u_solver.u_solver_sva.checks == 0) begin
      $error("no word reached the checks");
      failed++;
    end
    $display("tb_formal_sva: %0d word statuses and %0d locator writes checked",
             u_rx.u_rx_chk.checks, u_rx.u_solver.u_solver_sva.checks);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

endmodule
