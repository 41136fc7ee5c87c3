// Packs the marked entries of a vector into consecutive output slots from
// in_base on, in their input order, and drops those that land at or past
// OUT_N. Empty slots read zero. Each marked entry moves down by the number of
// unmarked entries below it, one bit of that distance per stage with the low
// bit first, which never lets two entries meet, and a barrel shift by in_base
// follows. Combinational, with CNT_W wide enough to hold IN_N.
module acf_compact #(
    parameter integer IN_N = 32,
    parameter integer OUT_N = 32,
    parameter integer W = 10,
    parameter integer BASE_W = 5,
    parameter integer CNT_W = 6
) (
    input  wire [   IN_N-1:0] in_mask,
    input  wire [ IN_N*W-1:0] in_data,
    input  wire [ BASE_W-1:0] in_base,
    output wire [  OUT_N-1:0] out_valid,
    output wire [OUT_N*W-1:0] out_data,
    output wire [  CNT_W-1:0] out_count
);

  function integer bits_for;
    input integer value;
    integer rem;
    begin
      rem = value;
      bits_for = 0;
      while (rem > 0) begin
        bits_for = bits_for + 1;
        rem = rem >> 1;
      end
      if (bits_for == 0) bits_for = 1;
    end
  endfunction

  localparam integer ZERO_W = bits_for(IN_N);
  localparam integer STAGES = bits_for(IN_N - 1);
  localparam integer MID_N = (IN_N < OUT_N) ? IN_N : OUT_N;
  localparam [CNT_W-1:0] IN_TOTAL = IN_N[CNT_W-1:0];

  reg [IN_N*ZERO_W-1:0] zeros;
  reg [IN_N-1:0] pack_valid;
  reg [IN_N*W-1:0] pack_data;
  reg [IN_N*ZERO_W-1:0] pack_dist;
  reg [OUT_N-1:0] slot_valid;
  reg [OUT_N*W-1:0] slot_data;
  reg [CNT_W-1:0] unmarked_total;
  integer scan_stage;
  integer scan_idx;
  integer pack_stage;
  integer pack_idx;
  integer pack_src;
  integer shift_stage;
  integer shift_idx;
  integer shift_src;

  // Unmarked entries at or below each index
  always @* begin
    for (scan_idx = 0; scan_idx < IN_N; scan_idx = scan_idx + 1) begin
      zeros[scan_idx*ZERO_W+:ZERO_W] = {ZERO_W{1'b0}};
      zeros[scan_idx*ZERO_W] = ~in_mask[scan_idx];
    end
    for (scan_stage = 0; (1 << scan_stage) < IN_N; scan_stage = scan_stage + 1) begin
      for (scan_idx = IN_N - 1; scan_idx >= (1 << scan_stage); scan_idx = scan_idx - 1) begin
        zeros[scan_idx*ZERO_W+:ZERO_W] = zeros[scan_idx*ZERO_W+:ZERO_W] +
            zeros[(scan_idx-(1<<scan_stage))*ZERO_W+:ZERO_W];
      end
    end
  end

  // For a marked entry the inclusive count equals its distance to travel, so
  // no separate exclusive scan is needed.
  always @* begin
    pack_src   = 0;
    pack_valid = in_mask;
    pack_data  = in_data;
    pack_dist  = zeros;
    for (pack_stage = 0; pack_stage < STAGES; pack_stage = pack_stage + 1) begin
      for (pack_idx = 0; pack_idx < IN_N; pack_idx = pack_idx + 1) begin
        pack_src = pack_idx + (1 << pack_stage);
        if (pack_src < IN_N && pack_valid[pack_src] && pack_dist[pack_src*ZERO_W+pack_stage]) begin
          pack_valid[pack_idx] = 1'b1;
          pack_data[pack_idx*W+:W] = pack_data[pack_src*W+:W];
          pack_dist[pack_idx*ZERO_W+:ZERO_W] = pack_dist[pack_src*ZERO_W+:ZERO_W];
        end else if (pack_dist[pack_idx*ZERO_W+pack_stage]) begin
          pack_valid[pack_idx] = 1'b0;
        end
      end
    end
  end

  // Shift up by the base
  always @* begin
    shift_src = 0;
    slot_valid = {OUT_N{1'b0}};
    slot_data = {(OUT_N * W) {1'b0}};
    slot_valid[MID_N-1:0] = pack_valid[MID_N-1:0];
    slot_data[MID_N*W-1:0] = pack_data[MID_N*W-1:0];
    for (shift_stage = 0; shift_stage < BASE_W; shift_stage = shift_stage + 1) begin
      if (in_base[shift_stage]) begin
        for (shift_idx = OUT_N - 1; shift_idx >= 0; shift_idx = shift_idx - 1) begin
          shift_src = shift_idx - (1 << shift_stage);
          if (shift_src >= 0) begin
            slot_valid[shift_idx] = slot_valid[shift_src];
            slot_data[shift_idx*W+:W] = slot_data[shift_src*W+:W];
          end else begin
            slot_valid[shift_idx] = 1'b0;
          end
        end
      end
    end
    for (shift_idx = 0; shift_idx < OUT_N; shift_idx = shift_idx + 1) begin
      if (!slot_valid[shift_idx]) slot_data[shift_idx*W+:W] = {W{1'b0}};
    end
  end

  always @* begin
    unmarked_total = {CNT_W{1'b0}};
    unmarked_total[ZERO_W-1:0] = zeros[(IN_N-1)*ZERO_W+:ZERO_W];
  end

  assign out_valid = slot_valid;
  assign out_data  = slot_data;
  assign out_count = IN_TOTAL - unmarked_total;

endmodule
