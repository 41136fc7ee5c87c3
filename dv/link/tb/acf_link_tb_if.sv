// Ports of one acf_link end, with the port rules as assertions

`include "acf_link_tb_defs.svh"

interface acf_link_end_if (
    input logic clk
);
  import acf_link_model_pkg::*;

  logic rst_n;
  logic tx_in_valid;
  logic tx_in_ready;
  logic [LINE_W-1:0] tx_in_data;
  logic line_tx_valid;
  logic line_tx_ready;
  logic line_tx_sof;
  logic [LINE_W-1:0] line_tx_data;
  logic line_rx_valid;
  logic line_rx_sof;
  logic [LINE_W-1:0] line_rx_data;
  logic line_rx_poison;
  logic rx_out_valid;
  logic rx_out_sof;
  logic [OUT_W-1:0] rx_out_data;
  logic link_up;
  logic retrain_req;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  bit [7:0] name = "?";
  bit checks_on = 0;

  // Line transmit holds its beat until taken
  property line_tx_hold;
    @(posedge clk) disable iff (!rst_n || !checks_on)
      line_tx_valid && !line_tx_ready |=>
        line_tx_valid && $stable(
        line_tx_data
    ) && $stable(
        line_tx_sof
    );
  endproperty
  line_tx_hold_a :
  assert property (line_tx_hold)
  else
    acf_link_log::error($sformatf("%s: line_tx beat changed or dropped before it was taken", name));

  // Once sending, a beat is offered in every cycle
  property line_tx_steady;
    @(posedge clk) disable iff (!rst_n || !checks_on) line_tx_valid |=> line_tx_valid;
  endproperty
  line_tx_steady_a :
  assert property (line_tx_steady)
  else acf_link_log::error($sformatf("%s: line_tx_valid fell while sending", name));

  // Framing of both output ports, and outputs in and just after reset. The
  // message lists tx_in_ready, line_tx_valid, line_tx_sof, rx_out_valid,
  // link_up, retrain_req and pready.
  int tx_beat;
  int out_transfer;
  int since_reset;

  function bit outputs_low();
    return tx_in_ready === 1'b0 && line_tx_valid === 1'b0 && line_tx_sof === 1'b0 &&
        line_tx_data === '0 && rx_out_valid === 1'b0 && rx_out_sof === 1'b0 &&
        rx_out_data === '0 && link_up === 1'b0 && retrain_req === 1'b0 &&
        pready === 1'b0 && pslverr === 1'b0 && prdata === '0;
  endfunction

  always @(posedge clk) begin
    if (!checks_on) begin
      since_reset = 0;
    end else if (rst_n !== 1'b1) begin
      if (!outputs_low()) acf_link_log::error($sformatf("%s: outputs not low in reset", name));
      since_reset  = 0;
      tx_beat      = 0;
      out_transfer = 0;
    end else begin
      since_reset++;
      if (since_reset == 1 && !outputs_low())
        acf_link_log::error($sformatf(
                            "%s: outputs not low after reset: %b %b %b %b %b %b %b",
                            name,
                            tx_in_ready,
                            line_tx_valid,
                            line_tx_sof,
                            rx_out_valid,
                            link_up,
                            retrain_req,
                            pready
                            ));
      if ($isunknown({tx_in_ready, line_tx_valid, rx_out_valid, link_up, retrain_req, pready}))
        acf_link_log::error($sformatf("%s: control output unknown", name));
      if (since_reset >= 9 && line_tx_valid !== 1'b1)
        acf_link_log::error($sformatf(
                            "%s: line_tx_valid low %0d cycles after reset", name, since_reset - 1));

      if (line_tx_valid && line_tx_ready) begin
        if (line_tx_sof !== (tx_beat == 0))
          acf_link_log::error(
              $sformatf("%s: line_tx_sof %0b on beat %0d of a flit", name, line_tx_sof, tx_beat));
        tx_beat = (tx_beat + 1) % FLIT_BEATS;
      end

      if (rx_out_valid) begin
        if (rx_out_sof !== (out_transfer == 0))
          acf_link_log::error(
              $sformatf(
              "%s: rx_out_sof %0b on transfer %0d of a flit", name, rx_out_sof, out_transfer));
        out_transfer = (out_transfer + 1) % (FLIT_BEATS / 2);
      end else if (out_transfer != 0) begin
        acf_link_log::error($sformatf(
                            "%s: rx_out gap after transfer %0d of a flit", name, out_transfer));
        out_transfer = 0;
      end
    end
  end
endinterface
