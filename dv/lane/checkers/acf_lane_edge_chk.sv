// Clock-edge rule of the lane block, bound into every acf_lane instance
module acf_lane_edge_chk #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    phy_rx_clk,
    rst_n,
    psel,
    penable,
    rx_out_valid,
    rx_out_soc,
    rx_out_data,
    rx_out_erase,
    rx_aligned,
    irq,
    prdata,
    pready,
    pslverr,
    rd_answer,
    rd_done,
    rd_fail,
    rxs_rd_data,
    cause_event,
    reg_rx_in_reset,
    cfg_idle,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  timeunit 1fs; timeprecision 1fs;

  `include "acf_lane_defs.vh"

  localparam integer RAM_ADDR_W = acf_lane_clog2(FIFO_DEPTH);

  input logic clk;
  input logic phy_rx_clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic rx_out_valid;
  input logic rx_out_soc;
  input logic [BEAT_W-1:0] rx_out_data;
  input logic [DATA_LANES-1:0] rx_out_erase;
  input logic rx_aligned;
  input logic irq;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic rd_answer;
  input logic rd_done;
  input logic rd_fail;
  input logic [RD_DATA_W-1:0] rxs_rd_data;
  input logic [PHY_CAUSES-1:0] cause_event;
  input logic reg_rx_in_reset;
  input logic cfg_idle;
  input logic ram_wr_en;
  input logic [RAM_ADDR_W-1:0] ram_wr_addr;
  input logic [FIFO_W-1:0] ram_wr_data;

  // Values as the flops behind them sample them
  logic [RD_DATA_W-1:0] answer_sampled;
  logic [FIFO_W-1:0] ram_data_written;

  assign answer_sampled   = rd_done ? rxs_rd_data : '0;
  assign ram_data_written = ram_wr_en ? ram_wr_data : '0;

  // Latest rising edge of each clock, in fs
  time clk_edge;
  time phy_edge;
  time rst_fall;
  time apb_change;
  bit clk_seen;
  bit phy_seen;
  bit armed;

  // Counts
  longint checked;
  longint off_edge;
  longint with_apb;

  initial begin
    clk_seen = 0;
    phy_seen = 0;
    armed = 0;
    checked = 0;
    off_edge = 0;
    with_apb = 0;
  end

  always @(posedge clk) begin
    clk_edge = $time;
    clk_seen = 1;
  end

  always @(posedge phy_rx_clk) begin
    phy_edge = $time;
    phy_seen = 1;
  end

  // Nothing is judged before the first reset, so values may start as X
  always @(negedge rst_n) begin
    rst_fall = $time;
    armed = 1;
  end

  always @(psel or penable) apb_change = $time;

  function automatic bit exempt();
    return !armed || rst_n !== 1'b1 || $time == rst_fall;
  endfunction

  function automatic void judge(string what, bit phy_domain);
    time edge_at;
    bit  seen;
    if (exempt()) return;
    edge_at = phy_domain ? phy_edge : clk_edge;
    seen = phy_domain ? phy_seen : clk_seen;
    checked++;
    if (seen && edge_at == $time) begin
      acf_lane_model_pkg::acf_lane_log::passed();
      return;
    end
    off_edge++;
    acf_lane_model_pkg::acf_lane_log::error($sformatf(
                                            "%m: %s changed at %0.6f ns, %0.6f ns after the latest rising edge of %s",
                                            what,
                                            real'($time) * 1.0e-6,
                                            real'($time - edge_at) * 1.0e-6,
                                            phy_domain ? "phy_rx_clk" : "clk"
                                            ));
  endfunction

  // The read handshake's outputs follow psel and penable, which the
  // testbench drives between clk edges. A change in a timestep where one
  // of them changed is not judged. The #0 lets the APB record of that
  // timestep settle first.
  task automatic judge_apb(string what);
    #0;
    if (!exempt() && apb_change == $time) begin
      with_apb++;
      return;
    end
    judge(what, 0);
  endtask

  // Ports in clk
  always @(rx_out_valid) judge("rx_out_valid", 0);
  always @(rx_out_soc) judge("rx_out_soc", 0);
  always @(rx_out_data) judge("rx_out_data", 0);
  always @(rx_out_erase) judge("rx_out_erase", 0);
  always @(rx_aligned) judge("rx_aligned", 0);
  always @(irq) judge("irq", 0);
  always @(prdata) judge("prdata", 0);
  always @(pready) judge("pready", 0);
  always @(pslverr) judge("pslverr", 0);

  // Receive-half values that the registers sample
  always @(rd_answer) judge("u_regs.rd_answer", 0);
  always @(rd_done) judge_apb("u_regs.rd_done");
  always @(rd_fail) judge_apb("u_regs.rd_fail");
  always @(answer_sampled) judge_apb("u_regs.rxs_rd_data as sampled");
  always @(cause_event) judge("u_regs.cause_event", 0);
  always @(reg_rx_in_reset) judge("u_regs.reg_rx_in_reset", 0);
  always @(cfg_idle) judge("u_regs.cfg_idle", 0);

  // FIFO storage write port in phy_rx_clk
  always @(ram_wr_en) judge("u_fifo.u_ram.wr_en", 1);
  always @(ram_wr_addr) judge("u_fifo.u_ram.wr_addr", 1);
  always @(ram_data_written) judge("u_fifo.u_ram.wr_data as written", 1);

  final
    $display(
        "%m: %0d changes checked, %0d off the clock edge, %0d with an APB input not judged",
        checked,
        off_edge,
        with_apb
    );

endmodule

bind acf_lane acf_lane_edge_chk #(
    .DATA_LANES (DATA_LANES),
    .SPARE_LANES(SPARE_LANES),
    .AM_PERIOD  (AM_PERIOD),
    .SKEW_WORDS (SKEW_WORDS),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_edge_chk (
    .clk(clk),
    .phy_rx_clk(phy_rx_clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .rx_out_valid(rx_out_valid),
    .rx_out_soc(rx_out_soc),
    .rx_out_data(rx_out_data),
    .rx_out_erase(rx_out_erase),
    .rx_aligned(rx_aligned),
    .irq(irq),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .rd_answer(u_regs.rd_answer),
    .rd_done(u_regs.rd_done),
    .rd_fail(u_regs.rd_fail),
    .rxs_rd_data(u_regs.rxs_rd_data),
    .cause_event(u_regs.cause_event),
    .reg_rx_in_reset(u_regs.reg_rx_in_reset),
    .cfg_idle(u_regs.cfg_idle),
    .ram_wr_en(u_fifo.u_ram.wr_en),
    .ram_wr_addr(u_fifo.u_ram.wr_addr),
    .ram_wr_data(u_fifo.u_ram.wr_data)
);
