// Statistics counter with synchronous clear
module acf_reg_counter #(
    parameter integer WIDTH = 48,
    parameter integer INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             inc_en,
    input  wire [INC_W-1:0] inc_value,
    output wire [WIDTH-1:0] count
);

  reg [WIDTH-1:0] count_q;

  // An event in the cycle of a clear is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= {WIDTH{1'b0}};
    else if (clear) count_q <= {WIDTH{1'b0}};
    else if (inc_en) count_q <= count_q + {{(WIDTH - INC_W) {1'b0}}, inc_value};
  end

  assign count = count_q;

endmodule
