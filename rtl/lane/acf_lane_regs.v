// APB4 registers of the lane block. Registers on the clk side answer after
// one wait state. A read of the receive half sends a tagged request across
// and waits for the answer with that tag, or ends with an error when that
// half is in reset, has not answered within RD_TIMEOUT cycles, or still owes
// the answer of a read that timed out. The receive configuration goes across
// by a toggle handshake whenever it is written, and again each time the
// receive half leaves reset.
module acf_lane_regs #(
    parameter integer DATA_LANES  = 32,
    parameter integer SPARE_LANES = 2,
    parameter integer AM_PERIOD   = 2048,
    parameter integer SKEW_WORDS  = 4,
    parameter integer FIFO_DEPTH  = 16
) (
    clk,
    rst_n,
    rx_rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    reg_tx_active,
    reg_repair,
    tx_pending,
    tx_mode,
    reg_cfg_req,
    reg_cfg_data,
    rxs_cfg_ack,
    reg_rd_req,
    reg_rd_tag,
    rxs_rd_ack,
    rxs_rd_tag,
    rxs_rd_data,
    rxs_cause_req,
    reg_cause_ack,
    rxs_aligned,
    rxs_framing_up,
    rx_aligned,
    irq
);

  `include "acf_lane_defs.vh"

  input wire clk;
  input wire rst_n;
  // Receive half's reset, asserted and released in this clock; low whenever
  // rst_n is
  input wire rx_rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  // The byte offset and pprot take no part in decoding
  // verilator lint_off UNUSEDSIGNAL
  input wire [11:0] paddr;
  input wire [2:0] pprot;
  // verilator lint_on UNUSEDSIGNAL
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // Transmit
  output wire reg_tx_active;
  output wire [REPAIR_W-1:0] reg_repair;
  input wire tx_pending;
  input wire tx_mode;

  // Receive configuration
  output wire reg_cfg_req;
  output wire [CFG_W-1:0] reg_cfg_data;
  input wire rxs_cfg_ack;

  // Reads of the receive half
  output wire reg_rd_req;
  output wire [RD_TAG_W-1:0] reg_rd_tag;
  input wire rxs_rd_ack;
  input wire [RD_TAG_W-1:0] rxs_rd_tag;
  input wire [RD_DATA_W-1:0] rxs_rd_data;

  // Causes and status of the receive half
  input wire [PHY_CAUSES-1:0] rxs_cause_req;
  output wire [PHY_CAUSES-1:0] reg_cause_ack;
  input wire rxs_aligned;
  input wire rxs_framing_up;
  output wire rx_aligned;
  output wire irq;

  // Register map
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_PARAMS = 10'h001;
  localparam [9:0] WORD_CTRL = 10'h002;
  localparam [9:0] WORD_STATUS = 10'h003;
  localparam [9:0] WORD_CAUSE = 10'h004;
  localparam [9:0] WORD_IRQ_EN = 10'h005;
  localparam [9:0] WORD_REPAIR = 10'h006;
  localparam [9:0] WORD_THRESH = 10'h007;
  localparam [9:0] WORD_ERASE = 10'h008;
  localparam [9:0] WORD_LANE_SEL = 10'h009;
  // LANE_STATE, LANE_PRBS_ERRS, LANE_BAD_MARKERS and LANE_LOSSES in item order
  localparam [9:0] WORD_LANE_FIRST = 10'h00A;
  localparam [9:0] WORD_LANE_LAST = 10'h00D;
  // Receive counters, a low and a high word each from 0x040 in item order
  localparam [8:0] PAIR_COUNTER_FIRST = 9'h008;
  localparam [8:0] PAIR_COUNTER_LAST = 9'h00C;

  // CTRL, STATUS and THRESH fields
  localparam integer CTRL_TX_ACTIVE = 0;
  localparam integer CTRL_RX_RESTART = 1;
  localparam integer CTRL_CLEAR = 2;
  localparam integer ST_RX_RESET = 0;
  localparam integer ST_ALIGNED = 1;
  localparam integer ST_FRAMING_UP = 2;
  localparam integer ST_TX_PENDING = 3;
  localparam integer ST_TX_MODE = 4;
  localparam integer ST_READ_BLOCKED = 5;
  localparam integer THRESH_TOL_LO = 0;
  localparam integer THRESH_LOSS_LO = 8;
  localparam integer REPAIR_ENABLE = 7;

  localparam integer COUNT_W = acf_lane_clog2(RD_TIMEOUT);
  localparam integer COUNT_LAST_VALUE = RD_TIMEOUT - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = COUNT_LAST_VALUE[COUNT_W-1:0];
  localparam [LANE_IDX_W-1:0] LANE_END = PHYS_LANES[LANE_IDX_W-1:0];
  localparam [RD_ITEM_W-1:0] ITEM_COUNTER_FIRST = RD_BEATS;
  localparam integer COUNTER_HIGH_W = RD_DATA_W - 32;

  localparam [31:0] PARAMS_VALUE = {
    3'd0, FIFO_DEPTH[4:0], 3'd0, PERIOD_W[4:0], SKEW_WORDS[3:0], SPARE_LANES[3:0], PHYS_LANES[7:0]
  };

  // State on rst_n
  reg apb_setup_q;
  reg apb_wait_q;
  reg apb_ready_q;
  reg apb_error_q;
  reg [31:0] apb_rdata_q;
  reg [COUNT_W-1:0] apb_count_q;
  reg [COUNTER_HIGH_W-1:0] reg_capture_q;
  reg reg_tx_active_q;
  reg [REPAIR_W-1:0] reg_repair_q;
  reg [TOL_W-1:0] reg_tol_q;
  reg [LOSS_W-1:0] reg_loss_q;
  reg [DATA_LANES-1:0] reg_erase_q;
  reg [LANE_IDX_W-1:0] reg_lane_sel_q;
  reg [CAUSES-1:0] reg_cause_q;
  reg [CAUSES-1:0] reg_irq_en_q;

  // Handshake state on rx_rst_n
  reg reg_cfg_req_q;
  reg [CFG_W-1:0] reg_cfg_data_q;
  reg reg_cfg_dirty_q;
  reg reg_cfg_restart_q;
  reg reg_cfg_clear_q;
  reg reg_rd_req_q;
  reg [RD_TAG_W-1:0] reg_rd_tag_q;
  reg reg_rd_busy_q;
  reg [PHY_CAUSES-1:0] reg_cause_seen_q;

  // Synchronizers
  wire reg_cfg_ack_sync;
  wire reg_rd_ack_sync;
  wire [PHY_CAUSES-1:0] reg_cause_sync;
  wire reg_aligned_sync;
  wire reg_framing_up_sync;

  wire reg_rx_in_reset = !rx_rst_n;

  acf_sync_bit #(
      .WIDTH(1)
  ) u_cfg_ack_sync (
      .clk(clk),
      .rst_n(rx_rst_n),
      .d(rxs_cfg_ack),
      .q(reg_cfg_ack_sync)
  );

  acf_sync_bit #(
      .WIDTH(1)
  ) u_rd_ack_sync (
      .clk(clk),
      .rst_n(rx_rst_n),
      .d(rxs_rd_ack),
      .q(reg_rd_ack_sync)
  );

  acf_sync_bit #(
      .WIDTH(PHY_CAUSES)
  ) u_cause_sync (
      .clk(clk),
      .rst_n(rx_rst_n),
      .d(rxs_cause_req),
      .q(reg_cause_sync)
  );

  acf_sync_bit #(
      .WIDTH(2)
  ) u_status_sync (
      .clk(clk),
      .rst_n(rx_rst_n),
      .d({rxs_framing_up, rxs_aligned}),
      .q({reg_framing_up_sync, reg_aligned_sync})
  );

  // APB access phases
  wire apb_access = psel && penable && apb_setup_q;
  wire apb_first = apb_access && !apb_ready_q && !apb_wait_q;
  wire apb_write = apb_access && apb_ready_q && pwrite;

  // Address decode
  wire [9:0] word = paddr[11:2];
  wire [8:0] pair = paddr[11:3];
  wire high_word = paddr[2];

  wire sel_id = word == WORD_ID;
  wire sel_params = word == WORD_PARAMS;
  wire sel_ctrl = word == WORD_CTRL;
  wire sel_status = word == WORD_STATUS;
  wire sel_cause = word == WORD_CAUSE;
  wire sel_irq_en = word == WORD_IRQ_EN;
  wire sel_repair = word == WORD_REPAIR;
  wire sel_thresh = word == WORD_THRESH;
  wire sel_erase = word == WORD_ERASE;
  wire sel_lane_sel = word == WORD_LANE_SEL;
  wire sel_lane = word >= WORD_LANE_FIRST && word <= WORD_LANE_LAST;
  wire sel_counter = pair >= PAIR_COUNTER_FIRST && pair <= PAIR_COUNTER_LAST;
  wire mapped = word <= WORD_LANE_LAST || sel_counter;

  // Item and lane of a read of the receive half
  wire phy_read = !pwrite && (sel_lane || (sel_counter && !high_word));
  wire [3:0] lane_item = word[3:0] - WORD_LANE_FIRST[3:0];
  wire [3:0] counter_item = pair[3:0] - PAIR_COUNTER_FIRST[3:0];
  wire [RD_ITEM_W-1:0] read_item = sel_lane ? lane_item : ITEM_COUNTER_FIRST + counter_item;
  wire [LANE_IDX_W-1:0] read_lane = sel_lane ? reg_lane_sel_q : {LANE_IDX_W{1'b0}};

  // Read handshake. An answer counts only while a request is outstanding and
  // only with the outstanding tag, so a late answer to a read that was ended
  // by a reset can never complete a later read.
  wire rd_start = apb_first && phy_read && !reg_rx_in_reset && !reg_rd_busy_q;
  wire rd_answer = reg_rd_busy_q && (reg_rd_ack_sync == reg_rd_req_q) &&
      (rxs_rd_tag == reg_rd_tag_q);
  wire rd_done = apb_wait_q && apb_access && rd_answer;
  wire rd_fail = apb_wait_q && apb_access && !rd_answer &&
      (reg_rx_in_reset || apb_count_q == COUNT_LAST);

  wire [RD_ITEM_W-1:0] answer_item = reg_rd_tag_q[RD_TAG_W-1-:RD_ITEM_W];
  wire [LANE_IDX_W-1:0] answer_lane = reg_rd_tag_q[1+:LANE_IDX_W];
  wire answer_counter = answer_item >= ITEM_COUNTER_FIRST;
  wire answer_zero = !answer_counter && answer_lane >= LANE_END;
  wire [31:0] answer_low = answer_zero ? 32'd0 : rxs_rd_data[31:0];

  // Writes
  wire write_ctrl = apb_write && sel_ctrl && pstrb[0];
  wire write_thresh = apb_write && sel_thresh;
  wire write_erase = apb_write && sel_erase;
  wire write_repair = apb_write && sel_repair;
  wire command_restart = write_ctrl && pwdata[CTRL_RX_RESTART];
  wire command_clear = write_ctrl && pwdata[CTRL_CLEAR];
  wire [CAUSES-1:0] cause_clear = (apb_write && sel_cause && pstrb[0]) ?
      pwdata[CAUSES-1:0] : {CAUSES{1'b0}};

  // Repair set as written, with its check: no enabled lane named twice or
  // out of range, and TRAIN requested and in force
  reg [REPAIR_W-1:0] repair_written;
  reg repair_illegal;
  integer field;
  integer other;
  integer erase_bit;
  integer read_field;

  always @(*) begin
    repair_written = reg_repair_q;
    for (field = 0; field < SPARE_LANES; field = field + 1) begin
      if (pstrb[field]) begin
        repair_written[field*REPAIR_FIELD_W+:REPAIR_FIELD_W] = {
          pwdata[field*8+REPAIR_ENABLE], pwdata[field*8+:LANE_IDX_W]
        };
      end
    end

    repair_illegal = reg_tx_active_q || tx_mode;
    for (field = 0; field < SPARE_LANES; field = field + 1) begin
      if (repair_written[field*REPAIR_FIELD_W+LANE_IDX_W]) begin
        if (repair_written[field*REPAIR_FIELD_W+:LANE_IDX_W] >= LANE_END) repair_illegal = 1'b1;
        for (other = field + 1; other < SPARE_LANES; other = other + 1) begin
          if (repair_written[other*REPAIR_FIELD_W+LANE_IDX_W] &&
              repair_written[other*REPAIR_FIELD_W+:LANE_IDX_W] ==
              repair_written[field*REPAIR_FIELD_W+:LANE_IDX_W])
            repair_illegal = 1'b1;
        end
      end
    end
  end

  wire config_error = write_repair && repair_illegal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tx_active_q <= 1'b0;
      reg_repair_q <= {REPAIR_W{1'b0}};
      reg_tol_q <= SYNC_TOLERANCE_RESET;
      reg_loss_q <= LOSS_MARKERS_RESET;
      reg_erase_q <= {DATA_LANES{1'b0}};
      reg_lane_sel_q <= {LANE_IDX_W{1'b0}};
      reg_irq_en_q <= {CAUSES{1'b0}};
    end else begin
      if (write_ctrl) reg_tx_active_q <= pwdata[CTRL_TX_ACTIVE];
      if (write_repair && !repair_illegal) reg_repair_q <= repair_written;
      if (write_thresh && pstrb[0]) reg_tol_q <= pwdata[THRESH_TOL_LO+:TOL_W];
      if (write_thresh && pstrb[1]) reg_loss_q <= pwdata[THRESH_LOSS_LO+:LOSS_W];
      for (erase_bit = 0; erase_bit < DATA_LANES; erase_bit = erase_bit + 1) begin
        if (write_erase && pstrb[erase_bit>>3]) reg_erase_q[erase_bit] <= pwdata[erase_bit];
      end
      if (apb_write && sel_lane_sel && pstrb[0]) reg_lane_sel_q <= pwdata[LANE_IDX_W-1:0];
      if (apb_write && sel_irq_en && pstrb[0]) reg_irq_en_q <= pwdata[CAUSES-1:0];
    end
  end

  // Sticky causes. Each toggle of a receive-half cause request sets its
  // cause, and an event wins over a clear in the same cycle.
  wire [PHY_CAUSES-1:0] cause_event = reg_cause_sync ^ reg_cause_seen_q;
  wire [CAUSES-1:0] cause_set;

  assign cause_set[PHY_CAUSES-1:0] = cause_event;
  assign cause_set[CAUSE_CONFIG]   = config_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reg_cause_q <= {CAUSES{1'b0}};
    else reg_cause_q <= (reg_cause_q & ~cause_clear) | cause_set;
  end

  always @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) reg_cause_seen_q <= {PHY_CAUSES{1'b0}};
    else reg_cause_seen_q <= reg_cause_sync;
  end

  // Configuration sender. A record goes out when none is outstanding and a
  // configuration register or command was written since the last one, and
  // once after reset. A write in the cycle a record goes out is sent in the
  // next record, which carries the values of that time.
  wire cfg_idle = reg_cfg_ack_sync == reg_cfg_req_q;
  wire cfg_send = cfg_idle && (reg_cfg_dirty_q || reg_cfg_restart_q || reg_cfg_clear_q);
  wire cfg_written = write_thresh || write_erase;

  always @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      reg_cfg_req_q <= 1'b0;
      reg_cfg_data_q <= {CFG_W{1'b0}};
      reg_cfg_dirty_q <= 1'b1;
      reg_cfg_restart_q <= 1'b0;
      reg_cfg_clear_q <= 1'b0;
    end else begin
      if (cfg_send) begin
        reg_cfg_req_q <= ~reg_cfg_req_q;
        reg_cfg_data_q[CFG_ERASE_LO+:DATA_LANES] <= reg_erase_q;
        reg_cfg_data_q[CFG_TOL_LO+:TOL_W] <= reg_tol_q;
        reg_cfg_data_q[CFG_LOSS_LO+:LOSS_W] <= reg_loss_q;
        reg_cfg_data_q[CFG_RESTART] <= reg_cfg_restart_q;
        reg_cfg_data_q[CFG_CLEAR] <= reg_cfg_clear_q;
      end

      if (cfg_written) reg_cfg_dirty_q <= 1'b1;
      else if (cfg_send) reg_cfg_dirty_q <= 1'b0;

      if (command_restart) reg_cfg_restart_q <= 1'b1;
      else if (cfg_send) reg_cfg_restart_q <= 1'b0;

      if (command_clear) reg_cfg_clear_q <= 1'b1;
      else if (cfg_send) reg_cfg_clear_q <= 1'b0;
    end
  end

  // Read requests: the tag is the select and the new toggle value
  always @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      reg_rd_req_q  <= 1'b0;
      reg_rd_tag_q  <= {RD_TAG_W{1'b0}};
      reg_rd_busy_q <= 1'b0;
    end else begin
      if (rd_start) begin
        reg_rd_req_q  <= ~reg_rd_req_q;
        reg_rd_tag_q  <= {read_item, read_lane, ~reg_rd_req_q};
        reg_rd_busy_q <= 1'b1;
      end else if (rd_answer) begin
        reg_rd_busy_q <= 1'b0;
      end
    end
  end

  // Read data of the clk-side registers
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (sel_id) read_value = LANE_ID;
    if (sel_params) read_value = PARAMS_VALUE;
    if (sel_ctrl) read_value[CTRL_TX_ACTIVE] = reg_tx_active_q;
    if (sel_status) begin
      read_value[ST_RX_RESET] = reg_rx_in_reset;
      read_value[ST_ALIGNED] = reg_aligned_sync;
      read_value[ST_FRAMING_UP] = reg_framing_up_sync;
      read_value[ST_TX_PENDING] = tx_pending;
      read_value[ST_TX_MODE] = tx_mode;
      read_value[ST_READ_BLOCKED] = reg_rd_busy_q;
    end
    if (sel_cause) read_value[CAUSES-1:0] = reg_cause_q;
    if (sel_irq_en) read_value[CAUSES-1:0] = reg_irq_en_q;
    if (sel_repair) begin
      for (read_field = 0; read_field < SPARE_LANES; read_field = read_field + 1) begin
        read_value[read_field*8+:LANE_IDX_W] = reg_repair_q[read_field*REPAIR_FIELD_W+:LANE_IDX_W];
        read_value[read_field*8+REPAIR_ENABLE] = reg_repair_q[read_field*REPAIR_FIELD_W+LANE_IDX_W];
      end
    end
    if (sel_thresh) begin
      read_value[THRESH_TOL_LO+:TOL_W]   = reg_tol_q;
      read_value[THRESH_LOSS_LO+:LOSS_W] = reg_loss_q;
    end
    if (sel_erase) read_value[DATA_LANES-1:0] = reg_erase_q;
    if (sel_lane_sel) read_value[LANE_IDX_W-1:0] = reg_lane_sel_q;
    if (sel_counter && high_word) read_value[COUNTER_HIGH_W-1:0] = reg_capture_q;
  end

  // Access control. A clk-side access, and a read of the receive half that
  // cannot be sent, answers in the second access cycle; a sent read waits
  // for its answer, the reset of the receive half or the time-out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_setup_q <= 1'b0;
      apb_wait_q <= 1'b0;
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= 32'd0;
      apb_count_q <= {COUNT_W{1'b0}};
      reg_capture_q <= {COUNTER_HIGH_W{1'b0}};
    end else begin
      if (psel && !penable) apb_setup_q <= 1'b1;
      else if (apb_access && apb_ready_q) apb_setup_q <= 1'b0;

      apb_ready_q <= 1'b0;
      if (apb_first && rd_start) begin
        apb_wait_q  <= 1'b1;
        apb_count_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (apb_first) begin
        apb_ready_q <= 1'b1;
        apb_error_q <= !mapped || phy_read;
        apb_rdata_q <= (pwrite || !mapped || phy_read) ? 32'd0 : read_value;
      end else if (rd_done) begin
        apb_wait_q  <= 1'b0;
        apb_ready_q <= 1'b1;
        apb_error_q <= 1'b0;
        apb_rdata_q <= answer_low;
        if (answer_counter) reg_capture_q <= rxs_rd_data[RD_DATA_W-1:32];
      end else if (rd_fail) begin
        apb_wait_q  <= 1'b0;
        apb_ready_q <= 1'b1;
        apb_error_q <= 1'b1;
        apb_rdata_q <= 32'd0;
      end else if (apb_wait_q) begin
        apb_count_q <= apb_count_q + 1'b1;
      end
    end
  end

  assign prdata = apb_rdata_q;
  assign pready = apb_ready_q;
  assign pslverr = apb_ready_q && apb_error_q;
  assign reg_tx_active = reg_tx_active_q;
  assign reg_repair = reg_repair_q;
  assign reg_cfg_req = reg_cfg_req_q;
  assign reg_cfg_data = reg_cfg_data_q;
  assign reg_rd_req = reg_rd_req_q;
  assign reg_rd_tag = reg_rd_tag_q;
  assign reg_cause_ack = reg_cause_sync;
  assign rx_aligned = reg_aligned_sync;
  assign irq = |(reg_cause_q & reg_irq_en_q);

endmodule
