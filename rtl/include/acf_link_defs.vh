// Derived sizes, flit header layout and record layouts of the link layer.
// Included inside every acf_link_ module after its parameter list.

function integer acf_link_clog2;
  input integer value;
  integer rem;
  begin
    rem = value - 1;
    acf_link_clog2 = 0;
    while (rem > 0) begin
      acf_link_clog2 = acf_link_clog2 + 1;
      rem = rem >> 1;
    end
    if (acf_link_clog2 == 0) acf_link_clog2 = 1;
  end
endfunction

// Header, in the low HDR_W bits of beat 0
localparam integer HDR_W = (LINE_W >= 64) ? 64 : LINE_W;
localparam integer HDR_TYPE = 0;
localparam integer HDR_TYPE_W = 2;
localparam integer HDR_INIT_SEEN = 2;
localparam integer HDR_REQ_VALID = 3;
localparam integer HDR_REQ_KIND = 4;
localparam integer HDR_SEQ = 8;
localparam integer HDR_ACK = HDR_SEQ + SEQ_W;
localparam integer HDR_REQ_SEQ = HDR_ACK + SEQ_W;
localparam integer HDR_USED = HDR_REQ_SEQ + SEQ_W;

// Flit and ports
localparam integer FLIT_W = LINE_W * FLIT_BEATS;
localparam integer OUT_W = 2 * LINE_W;
localparam integer ROWS_PER_FLIT = FLIT_BEATS / 2;
localparam integer BEAT_W = acf_link_clog2(FLIT_BEATS);
localparam integer ROWSEL_W = acf_link_clog2(ROWS_PER_FLIT);
localparam integer PAYLOAD_W = FLIT_W - HDR_W - CRC_W;

// Windows and buffers
localparam integer SEQ_NUMS = 1 << SEQ_W;
localparam integer TX_W = acf_link_clog2(TX_FLITS);
localparam integer RX_W = acf_link_clog2(RX_FLITS);
localparam integer TX_ROWS = TX_FLITS * FLIT_BEATS;
localparam integer TX_ROW_W = TX_W + BEAT_W;
localparam integer RX_ROWS = RX_FLITS * ROWS_PER_FLIT;
localparam integer RX_ROW_W = RX_W + ROWSEL_W;
localparam integer TXB_RD_LAT = 2;
localparam integer REQ_DEPTH = 8;

// Flit types and request kinds
localparam [HDR_TYPE_W-1:0] TYPE_PAYLOAD = 2'd1;
localparam [HDR_TYPE_W-1:0] TYPE_NOP = 2'd2;
localparam [HDR_TYPE_W-1:0] TYPE_INIT = 2'd3;
localparam REQ_SELECTIVE = 1'b0;
localparam REQ_GO_BACK = 1'b1;

// CRC, in the top CRC_W bits of the last beat
localparam integer CRC_LO = LINE_W - CRC_W;
localparam integer LAST_DATA_W = LINE_W - CRC_W;

// Flit result from the receive check to the receive order unit: the
// decoded header, and whether the flit was good and written
localparam integer RES_GOOD = 0;
localparam integer RES_WRITTEN = 1;
localparam integer RES_TYPE = 2;
localparam integer RES_INIT_SEEN = RES_TYPE + HDR_TYPE_W;
localparam integer RES_REQ_VALID = RES_INIT_SEEN + 1;
localparam integer RES_REQ_KIND = RES_REQ_VALID + 1;
localparam integer RES_SEQ = RES_REQ_KIND + 1;
localparam integer RES_ACK = RES_SEQ + SEQ_W;
localparam integer RES_REQ_SEQ = RES_ACK + SEQ_W;
localparam integer RES_W = RES_REQ_SEQ + SEQ_W;

// Registers
localparam integer TIMER_W = 16;
localparam integer LIMIT_W = 8;
localparam integer CNT_W = 48;
localparam [TIMER_W-1:0] REPLAY_TIMEOUT_RESET = 16'd1024;
localparam [LIMIT_W-1:0] REPLAY_LIMIT_RESET = 8'd8;
localparam [TIMER_W-1:0] REQ_TIMEOUT_RESET = 16'd512;
localparam [TIMER_W-1:0] INIT_HOLDOFF_RESET = 16'd1024;
localparam [31:0] LINK_ID = 32'hACF1_0100;

// Counter events, one bit each on the event buses into the registers
localparam integer EV_TX_PAYLOAD = 0;
localparam integer EV_TX_NOP = 1;
localparam integer EV_TX_REPLAY = 2;
localparam integer EV_RX_DELIVERED = 3;
localparam integer EV_RX_BAD = 4;
localparam integer EV_RX_DUP = 5;
localparam integer EV_REQ_SEL = 6;
localparam integer EV_REQ_GBN = 7;
localparam integer EV_REQ_DROP = 8;
localparam integer EV_EXPIRY = 9;
localparam integer EV_ACK_ERR = 10;
localparam integer EV_STRAY = 11;
localparam integer EV_IGNORED = 12;
localparam integer EV_PAST = 13;
localparam integer EV_PEER_RESTART = 14;
localparam integer EV_NO_INIT = 15;
localparam integer EVENTS = 16;
