// Compacts the marked entries of a vector into consecutive output slots,
// starting at slot in_base; entries that land past OUT_N are dropped.
// Combinational; callers register around it.
module acf_compact #(
    parameter integer IN_N = 32,
    parameter integer OUT_N = 32,
    parameter integer W = 10,
    parameter integer BASE_W = 5,
    parameter integer CNT_W = 6
) (
    input  wire [      IN_N-1:0] in_mask,
    input  wire [    IN_N*W-1:0] in_data,
    input  wire [    BASE_W-1:0] in_base,
    output wire [     OUT_N-1:0] out_valid,
    output wire [   OUT_N*W-1:0] out_data,
    output wire [     CNT_W-1:0] out_count
);

endmodule
