// The two RAM tilings of the default build whose last macro has spare columns
module acf_ram_spare (
    input  wire         clk,
    input  wire         queue_wr_en,
    input  wire [  3:0] queue_wr_addr,
    input  wire [618:0] queue_wr_data,
    input  wire         queue_rd_en,
    input  wire [  3:0] queue_rd_addr,
    output wire [618:0] queue_rd_data,
    input  wire         lambda_wr_en,
    input  wire [  5:0] lambda_wr_addr,
    input  wire [615:0] lambda_wr_data,
    input  wire         lambda_rd_en,
    input  wire [  5:0] lambda_rd_addr,
    output wire [615:0] lambda_rd_data
);

  // Solver queue
  acf_ram_1r1w #(
      .WIDTH (619),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_queue (
      .clk(clk),
      .wr_en(queue_wr_en),
      .wr_addr(queue_wr_addr),
      .wr_data(queue_wr_data),
      .rd_en(queue_rd_en),
      .rd_addr(queue_rd_addr),
      .rd_data(queue_rd_data)
  );

  // Lambda buffer
  acf_ram_1r1w #(
      .WIDTH (616),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_lambda (
      .clk(clk),
      .wr_en(lambda_wr_en),
      .wr_addr(lambda_wr_addr),
      .wr_data(lambda_wr_data),
      .rd_en(lambda_rd_en),
      .rd_addr(lambda_rd_addr),
      .rd_data(lambda_rd_data)
  );

endmodule
