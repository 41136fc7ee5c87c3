// Symbol-error channel between an encoder and the far decoder

module acf_link_fec_channel #(
    parameter int SYM_W = 10,
    parameter int LANES = 32,
    parameter int N = 542,
    parameter int T = 15
) (
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,
    input logic                   in_soc,
    input logic [LANES*SYM_W-1:0] in_data,

    output logic                   out_valid,
    output logic                   out_soc,
    output logic [LANES*SYM_W-1:0] out_data
);

  localparam int DATA_W = LANES * SYM_W;
  localparam int BEATS = (N + LANES - 1) / LANES;
  localparam int MAX_ERRORS = 2 * T;

  // Settings, written by the testbench before traffic
  int unsigned delay = 8;
  bit errors_on = 1'b0;

  // Error count weights for 0 to MAX_ERRORS errors per word
  int unsigned weight[0:MAX_ERRORS];

  // Statistics
  int unsigned words;
  int unsigned words_beyond_t;
  int unsigned symbols_hit;
  int unsigned count_histogram[0:MAX_ERRORS];

  // Errors of each word sent, oldest first, for the decoder status check
  int unsigned word_errors[$];

  logic [DATA_W-1:0] pattern[0:BEATS-1];
  int unsigned beat;
  bit in_word;

  typedef struct packed {
    logic valid;
    logic soc;
    logic [DATA_W-1:0] data;
  } beat_t;

  beat_t line[$];

  function automatic int unsigned draw_count();
    int unsigned total = 0;
    int unsigned pick;
    foreach (weight[i]) total += weight[i];
    if (!errors_on || total == 0) return 0;
    pick = $urandom_range(total - 1);
    foreach (weight[i]) begin
      if (pick < weight[i]) return i;
      pick -= weight[i];
    end
    return 0;
  endfunction

  // Distinct positions among the N code symbols, each with a non-zero value
  task automatic new_pattern(output int unsigned count);
    bit used[int unsigned];
    int unsigned position;
    logic [SYM_W-1:0] value;
    foreach (pattern[i]) pattern[i] = '0;
    count = draw_count();
    for (int k = 0; k < count; k++) begin
      do position = $urandom_range(N - 1); while (used.exists(position));
      used[position] = 1'b1;
      value = SYM_W'($urandom_range((1 << SYM_W) - 1, 1));
      pattern[position/LANES][(position%LANES)*SYM_W+:SYM_W] = value;
    end
  endtask

  always_ff @(posedge clk) begin
    beat_t now;
    int unsigned count;
    now = '{valid: 1'b0, soc: 1'b0, data: '0};
    if (!rst_n) begin
      in_word <= 1'b0;
      beat    <= 0;
    end else if (in_valid) begin
      int unsigned index;
      index = in_soc ? 0 : beat;
      if (in_soc) begin
        new_pattern(count);
        word_errors.push_back(count);
        words++;
        if (count > T) words_beyond_t++;
        symbols_hit += count;
        count_histogram[count]++;
      end
      now.valid = 1'b1;
      now.soc   = in_soc;
      now.data  = (in_soc || in_word) && index < BEATS ? in_data ^ pattern[index] : in_data;
      beat    <= index + 1;
      in_word <= in_soc || (in_word && index + 1 < BEATS);
    end

    line.push_back(now);
    while (line.size() > delay + 1) void'(line.pop_front());
    if (line.size() == delay + 1) begin
      out_valid <= line[0].valid;
      out_soc   <= line[0].soc;
      out_data  <= line[0].data;
    end else begin
      out_valid <= 1'b0;
      out_soc   <= 1'b0;
      out_data  <= '0;
    end
  end

endmodule
