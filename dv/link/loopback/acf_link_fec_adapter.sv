// Link line ports to the codec: two flits per RS(542,512) codeword

module acf_link_fec_adapter #(
    parameter int LINE_W = 320,
    parameter int FLIT_BEATS = 8,
    parameter int DATA_BEATS = 16
) (
    input logic clk,
    input logic rst_n,

    // Extra transmit stall, on top of the parity slot
    input logic stall,

    // Link line transmit
    input  logic              line_tx_valid,
    output logic              line_tx_ready,
    input  logic              line_tx_sof,
    input  logic [LINE_W-1:0] line_tx_data,

    // Link line receive
    output logic              line_rx_valid,
    output logic              line_rx_sof,
    output logic [LINE_W-1:0] line_rx_data,
    output logic              line_rx_poison,

    // Codec encoder input
    output logic              enc_valid,
    output logic              enc_soc,
    output logic [LINE_W-1:0] enc_data,

    // Codec decoder output
    input logic              dec_valid,
    input logic              dec_soc,
    input logic [LINE_W-1:0] dec_data,
    input logic              dec_poison
);

  localparam int COUNT_W = $clog2(DATA_BEATS + 2);

  int                 framing_errors;
  int                 parity_slots;
  int                 words_out;

  // Transmit framing
  // The link starts a flit on the first beat it sends after reset, so codeword
  // framing starts there and every flit must then begin on data beat 0 or 8.
  logic [COUNT_W-1:0] tx_count;
  logic               tx_started;
  logic               tx_parity_slot;
  logic               tx_take;

  assign tx_parity_slot = tx_count == DATA_BEATS;
  assign line_tx_ready = !tx_parity_slot && !stall;
  assign tx_take = line_tx_valid && line_tx_ready && (tx_started || line_tx_sof);

  assign enc_valid = tx_take || tx_parity_slot;
  assign enc_soc = tx_take && tx_count == 0;
  assign enc_data = tx_parity_slot ? '0 : line_tx_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_count   <= '0;
      tx_started <= 1'b0;
    end else begin
      if (tx_parity_slot) begin
        tx_count <= '0;
      end else if (tx_take) begin
        tx_count   <= tx_count + 1'b1;
        tx_started <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && line_tx_valid && line_tx_ready) begin
      if (!tx_started && !line_tx_sof) begin
        framing_errors++;
        $error("%m: line beat without SOF before the first flit");
      end else if (line_tx_sof != (tx_count % FLIT_BEATS == 0)) begin
        framing_errors++;
        $error("%m: SOF %0b on codeword data beat %0d", line_tx_sof, tx_count);
      end
    end
    if (rst_n && tx_parity_slot) parity_slots++;
  end

  // Receive framing
  // Beats 0 to 15 of each decoded word carry two flits. Beat 16 is parity and
  // is dropped. Poison covers the whole word, so both flits turn bad.
  logic [COUNT_W-1:0] rx_index;
  logic [COUNT_W-1:0] rx_beat;
  logic               rx_in_word;

  assign rx_beat = dec_soc ? '0 : rx_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_index       <= '0;
      rx_in_word     <= 1'b0;
      line_rx_valid  <= 1'b0;
      line_rx_sof    <= 1'b0;
      line_rx_data   <= '0;
      line_rx_poison <= 1'b0;
    end else begin
      line_rx_valid  <= 1'b0;
      line_rx_sof    <= 1'b0;
      line_rx_poison <= 1'b0;
      if (dec_valid && (dec_soc || rx_in_word)) begin
        if (rx_beat < DATA_BEATS) begin
          line_rx_valid  <= 1'b1;
          line_rx_sof    <= rx_beat % FLIT_BEATS == 0;
          line_rx_data   <= dec_data;
          line_rx_poison <= dec_poison;
        end
        rx_index   <= rx_beat + 1'b1;
        rx_in_word <= rx_beat < DATA_BEATS;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      if (dec_soc && rx_in_word) begin
        framing_errors++;
        $error("%m: decoded word cut after %0d beats", rx_index);
      end
      if (!dec_soc && !rx_in_word) begin
        framing_errors++;
        $error("%m: decoded beat outside a word");
      end
      if (rx_beat == DATA_BEATS) words_out++;
    end
  end

endmodule
