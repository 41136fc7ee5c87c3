// Compaction network against a plain reference, over several sizes

module compact_case #(
    parameter integer IN_N = 32,
    parameter integer OUT_N = 32,
    parameter integer W = 10,
    parameter integer BASE_W = 5,
    parameter integer CNT_W = 6,
    parameter integer TRIALS = 20000
) (
    input logic [63:0] seed,
    output int errors,
    output bit done
);

  logic [IN_N-1:0] in_mask;
  logic [IN_N*W-1:0] in_data;
  logic [BASE_W-1:0] in_base;
  wire [OUT_N-1:0] out_valid;
  wire [OUT_N*W-1:0] out_data;
  wire [CNT_W-1:0] out_count;

  acf_compact #(
      .IN_N(IN_N),
      .OUT_N(OUT_N),
      .W(W),
      .BASE_W(BASE_W),
      .CNT_W(CNT_W)
  ) u_dut (
      .in_mask(in_mask),
      .in_data(in_data),
      .in_base(in_base),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_count(out_count)
  );

  logic [63:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  task automatic check_one();
    int marked;
    int slot;
    logic [W-1:0] expect_data[OUT_N];
    bit expect_valid[OUT_N];
    for (int j = 0; j < OUT_N; j++) begin
      expect_valid[j] = 0;
      expect_data[j] = '0;
    end
    marked = 0;
    for (int i = 0; i < IN_N; i++) begin
      if (in_mask[i]) begin
        slot = int'(in_base) + marked;
        if (slot < OUT_N) begin
          expect_valid[slot] = 1;
          expect_data[slot] = in_data[i*W+:W];
        end
        marked++;
      end
    end
    #1;
    if (out_count !== CNT_W'(marked)) begin
      errors++;
      if (errors <= 5) $error("IN_N %0d OUT_N %0d: count %0d, expected %0d", IN_N, OUT_N, out_count, marked);
    end
    for (int j = 0; j < OUT_N; j++) begin
      if (out_valid[j] !== expect_valid[j] || out_data[j*W+:W] !== expect_data[j]) begin
        errors++;
        if (errors <= 5)
          $error("IN_N %0d OUT_N %0d mask %h base %0d: slot %0d is %b/%h, expected %b/%h", IN_N, OUT_N,
                 in_mask, in_base, j, out_valid[j], out_data[j*W+:W], expect_valid[j], expect_data[j]);
      end
    end
  endtask

  initial begin
    errors = 0;
    done = 0;
    #1;
    rng_state = seed ^ (64'(IN_N) << 32) ^ 64'(OUT_N * 977 + BASE_W);
    if (rng_state == 0) rng_state = 1;

    // Every mask and base where that is small enough, random ones elsewhere
    if (IN_N <= 8) begin
      for (int mask = 0; mask < (1 << IN_N); mask++) begin
        for (int base = 0; base < (1 << BASE_W); base++) begin
          in_mask = IN_N'(mask);
          in_base = BASE_W'(base);
          for (int i = 0; i < IN_N; i++) in_data[i*W+:W] = W'(rnd());
          check_one();
        end
      end
    end else begin
      for (int trial = 0; trial < TRIALS; trial++) begin
        int density;
        density = int'(rnd() % 5);
        for (int i = 0; i < IN_N; i++) begin
          case (density)
            0: in_mask[i] = (rnd() % 16) == 0;
            1: in_mask[i] = (rnd() % 2) == 0;
            2: in_mask[i] = (rnd() % 16) != 0;
            3: in_mask[i] = 1'b1;
            default: in_mask[i] = rnd() % 4 == 0;
          endcase
          in_data[i*W+:W] = W'(rnd());
        end
        in_base = (rnd() % 4 == 0) ? '0 : BASE_W'(rnd());
        check_one();
      end
    end
    done = 1;
  end

endmodule

module tb_compact;

  logic [63:0] seed;
  int errors[6];
  bit done[6];

  initial begin
    int value;
    value = 1;
    void'($value$plusargs("seed=%d", value));
    seed = 64'h2545_F491_4F6C_DD1D * 64'(value);
  end

  // Erasure list, Chien roots, the formal size and odd sizes
  compact_case #(.IN_N(32), .OUT_N(30), .W(10), .BASE_W(5), .CNT_W(6)) u_erasure (
      .seed(seed), .errors(errors[0]), .done(done[0]));
  compact_case #(.IN_N(32), .OUT_N(32), .W(12), .BASE_W(5), .CNT_W(6)) u_roots (
      .seed(seed), .errors(errors[1]), .done(done[1]));
  compact_case #(.IN_N(4), .OUT_N(4), .W(4), .BASE_W(2), .CNT_W(3)) u_small (
      .seed(seed), .errors(errors[2]), .done(done[2]));
  compact_case #(.IN_N(7), .OUT_N(5), .W(3), .BASE_W(3), .CNT_W(3)) u_narrow (
      .seed(seed), .errors(errors[3]), .done(done[3]));
  compact_case #(.IN_N(5), .OUT_N(9), .W(4), .BASE_W(4), .CNT_W(3)) u_wide (
      .seed(seed), .errors(errors[4]), .done(done[4]));
  compact_case #(.IN_N(1), .OUT_N(2), .W(2), .BASE_W(1), .CNT_W(1)) u_single (
      .seed(seed), .errors(errors[5]), .done(done[5]));

  initial begin
    int total;
    int failed_cases;
    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5]);
    total = 0;
    failed_cases = 0;
    foreach (errors[i]) begin
      total += errors[i];
      if (errors[i] != 0) failed_cases++;
    end
    $display("tb_compact: %0d errors", total);
    $display("tb_compact: %0d passed, %0d failed", $size(errors) - failed_cases, failed_cases);
    if (total != 0) $error("FAIL: %0d errors", total);
    $finish;
  end

endmodule
