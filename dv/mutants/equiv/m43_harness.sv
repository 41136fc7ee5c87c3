// Token type reset value of the scheduler, original against mutant

// One copy of the scheduler, with its registers as ports
module acf_m43_side #(
    parameter integer GATE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire line_tx_ready,
    input wire [9:0] txb_wr_seq,
    input wire txb_take_last,
    input wire [9:0] txb_base_seq,
    input wire txb_ack_moved,
    input wire [319:0] txb_rd_data,
    input wire [9:0] rxo_ack,
    input wire rxo_req_valid,
    input wire rxo_req_kind,
    input wire [9:0] rxo_req_seq,
    input wire rxo_link_up,
    input wire rxo_init_seen,
    input wire rxo_peer_ack_valid,
    input wire [9:0] rxo_peer_ack,
    input wire rxo_peer_req_valid,
    input wire rxo_peer_req_kind,
    input wire [9:0] rxo_peer_req_seq,
    input wire [15:0] cfg_replay_timeout,
    input wire [7:0] cfg_replay_limit,
    input wire reg_retrain_clear,
    output wire line_tx_valid,
    output wire [319:0] line_tx_data,
    output wire [44:0] outputs,
    output wire [1602:0] kept,
    input wire [1602:0] kept_read,
    output wire [1413:0] unreset,
    output wire [5:0] types,
    output wire [2:0] type_valids,
    output wire [324:0] line,
    output wire [383:0] beat_args,
    output wire [319:0] last_args,
    output wire [127:0] crc_values,
    input wire [127:0] crc_used
);

  // Ports
  wire line_tx_sof;
  wire sch_rd_valid;
  wire [9:0] sch_rd_seq;
  wire [2:0] sch_rd_beat;
  wire [9:0] sch_send_seq;
  wire sch_hold_valid;
  wire [9:0] sch_hold_seq;
  wire sch_req_taken;
  wire sch_retrain;
  wire sch_ev_payload;
  wire sch_ev_nop;
  wire sch_ev_replay;
  wire sch_ev_req_sel;
  wire sch_ev_req_gbn;
  wire sch_ev_req_drop;
  wire sch_ev_expiry;

  // CRC units, cut at their outputs
  wire [63:0] sch_crc_start;
  wire [319:0] sch_beat_s2;
  wire [63:0] sch_crc_beat;
  wire [63:0] sch_crc_last;
  wire [63:0] \sch_crc_beat.i ;
  wire [63:0] \sch_crc_last.i ;

  // Kept registers with a reset
  wire [9:0] sch_send_q;
  wire [3:0] sch_queue_count_q;
  wire sch_gbn_q;
  wire [9:0] sch_gbn_ptr_q;
  wire [9:0] sch_gbn_start_q;
  wire [15:0] sch_timer_q;
  wire [7:0] sch_run_q;
  wire sch_retrain_q;
  wire [2:0] sch_iss_beat_q;
  wire [1:0] sch_iss_type_q;
  wire sch_iss_read_q;
  wire sch_iss_replay_q;
  wire [9:0] sch_iss_seq_q;
  wire [2:0] sch_occ_q;
  wire sch_rd_valid_q;
  wire [9:0] sch_rd_seq_q;
  wire [2:0] sch_rd_beat_q;
  wire sch_hold_valid_q;
  wire [9:0] sch_hold_seq_q;
  wire sch_tok_valid_q;
  wire sch_tok_replay_q;
  wire sch_tok_valid_s1;
  wire sch_tok_valid_s2;
  wire [63:0] sch_crc_q;
  wire [3:0] sch_fifo_sof_q;
  wire [1:0] sch_fifo_rd_q;
  wire [1:0] sch_fifo_wr_q;
  wire [2:0] sch_fifo_count_q;
  wire sch_out_valid_q;
  wire sch_out_sof_q;
  wire sch_ev_payload_q;
  wire sch_ev_nop_q;
  wire sch_ev_replay_q;
  wire sch_ev_req_sel_q;
  wire sch_ev_req_gbn_q;
  wire sch_ev_req_drop_q;
  wire sch_ev_expiry_q;

  // Kept registers without a reset
  wire sch_tok_read_s1;
  wire sch_tok_replay_s1;
  wire [9:0] sch_tok_seq_s1;
  wire [2:0] sch_tok_beat_s1;
  wire sch_tok_read_s2;
  wire sch_tok_replay_s2;
  wire [9:0] sch_tok_seq_s2;
  wire [2:0] sch_tok_beat_s2;
  wire [9:0] \sch_queue_q[0] ;
  wire [9:0] \sch_queue_q[1] ;
  wire [9:0] \sch_queue_q[2] ;
  wire [9:0] \sch_queue_q[3] ;
  wire [9:0] \sch_queue_q[4] ;
  wire [9:0] \sch_queue_q[5] ;
  wire [9:0] \sch_queue_q[6] ;
  wire [9:0] \sch_queue_q[7] ;
  wire [319:0] \sch_fifo_data_q[0] ;
  wire [319:0] \sch_fifo_data_q[1] ;
  wire [319:0] \sch_fifo_data_q[2] ;
  wire [319:0] \sch_fifo_data_q[3] ;
  wire [4:0] \sch_fifo_tag_q[0] ;
  wire [4:0] \sch_fifo_tag_q[1] ;
  wire [4:0] \sch_fifo_tag_q[2] ;
  wire [4:0] \sch_fifo_tag_q[3] ;

  // Token types and line register
  wire [1:0] sch_tok_type_q;
  wire [319:0] sch_out_data_q;
  wire [4:0] sch_out_tag_q;
  wire [1:0] sch_tok_type_s1;
  wire [1:0] sch_tok_type_s2;

  // Kept registers as the logic reads them
  wire [9:0] \sch_send_q.i ;
  wire [3:0] \sch_queue_count_q.i ;
  wire \sch_gbn_q.i ;
  wire [9:0] \sch_gbn_ptr_q.i ;
  wire [9:0] \sch_gbn_start_q.i ;
  wire [15:0] \sch_timer_q.i ;
  wire [7:0] \sch_run_q.i ;
  wire \sch_retrain_q.i ;
  wire [2:0] \sch_iss_beat_q.i ;
  wire [1:0] \sch_iss_type_q.i ;
  wire \sch_iss_read_q.i ;
  wire \sch_iss_replay_q.i ;
  wire [9:0] \sch_iss_seq_q.i ;
  wire [2:0] \sch_occ_q.i ;
  wire \sch_rd_valid_q.i ;
  wire [9:0] \sch_rd_seq_q.i ;
  wire [2:0] \sch_rd_beat_q.i ;
  wire \sch_hold_valid_q.i ;
  wire [9:0] \sch_hold_seq_q.i ;
  wire \sch_tok_valid_q.i ;
  wire \sch_tok_replay_q.i ;
  wire \sch_tok_valid_s1.i ;
  wire \sch_tok_valid_s2.i ;
  wire [63:0] \sch_crc_q.i ;
  wire [3:0] \sch_fifo_sof_q.i ;
  wire [1:0] \sch_fifo_rd_q.i ;
  wire [1:0] \sch_fifo_wr_q.i ;
  wire [2:0] \sch_fifo_count_q.i ;
  wire \sch_out_valid_q.i ;
  wire \sch_out_sof_q.i ;
  wire \sch_ev_payload_q.i ;
  wire \sch_ev_nop_q.i ;
  wire \sch_ev_replay_q.i ;
  wire \sch_ev_req_sel_q.i ;
  wire \sch_ev_req_gbn_q.i ;
  wire \sch_ev_req_drop_q.i ;
  wire \sch_ev_expiry_q.i ;
  wire \sch_tok_read_s1.i ;
  wire \sch_tok_replay_s1.i ;
  wire [9:0] \sch_tok_seq_s1.i ;
  wire [2:0] \sch_tok_beat_s1.i ;
  wire \sch_tok_read_s2.i ;
  wire \sch_tok_replay_s2.i ;
  wire [9:0] \sch_tok_seq_s2.i ;
  wire [2:0] \sch_tok_beat_s2.i ;
  wire [9:0] \sch_queue_q[0].i ;
  wire [9:0] \sch_queue_q[1].i ;
  wire [9:0] \sch_queue_q[2].i ;
  wire [9:0] \sch_queue_q[3].i ;
  wire [9:0] \sch_queue_q[4].i ;
  wire [9:0] \sch_queue_q[5].i ;
  wire [9:0] \sch_queue_q[6].i ;
  wire [9:0] \sch_queue_q[7].i ;
  wire [319:0] \sch_fifo_data_q[0].i ;
  wire [319:0] \sch_fifo_data_q[1].i ;
  wire [319:0] \sch_fifo_data_q[2].i ;
  wire [319:0] \sch_fifo_data_q[3].i ;
  wire [4:0] \sch_fifo_tag_q[0].i ;
  wire [4:0] \sch_fifo_tag_q[1].i ;
  wire [4:0] \sch_fifo_tag_q[2].i ;
  wire [4:0] \sch_fifo_tag_q[3].i ;

  generate
    if (GATE) begin : g_gate
      gate_sched u_sched (.*);
    end else begin : g_gold
      gold_sched u_sched (.*);
    end
  endgenerate

  assign outputs = {
    line_tx_sof,
    sch_rd_valid,
    sch_rd_seq,
    sch_rd_beat,
    sch_send_seq,
    sch_hold_valid,
    sch_hold_seq,
    sch_req_taken,
    sch_retrain,
    sch_ev_payload,
    sch_ev_nop,
    sch_ev_replay,
    sch_ev_req_sel,
    sch_ev_req_gbn,
    sch_ev_req_drop,
    sch_ev_expiry
  };

  assign kept = {
    sch_send_q,
    sch_queue_count_q,
    sch_gbn_q,
    sch_gbn_ptr_q,
    sch_gbn_start_q,
    sch_timer_q,
    sch_run_q,
    sch_retrain_q,
    sch_iss_beat_q,
    sch_iss_type_q,
    sch_iss_read_q,
    sch_iss_replay_q,
    sch_iss_seq_q,
    sch_occ_q,
    sch_rd_valid_q,
    sch_rd_seq_q,
    sch_rd_beat_q,
    sch_hold_valid_q,
    sch_hold_seq_q,
    sch_tok_valid_q,
    sch_tok_replay_q,
    sch_tok_valid_s1,
    sch_tok_valid_s2,
    sch_crc_q,
    sch_fifo_sof_q,
    sch_fifo_rd_q,
    sch_fifo_wr_q,
    sch_fifo_count_q,
    sch_out_valid_q,
    sch_out_sof_q,
    sch_ev_payload_q,
    sch_ev_nop_q,
    sch_ev_replay_q,
    sch_ev_req_sel_q,
    sch_ev_req_gbn_q,
    sch_ev_req_drop_q,
    sch_ev_expiry_q,
    sch_tok_read_s1,
    sch_tok_replay_s1,
    sch_tok_seq_s1,
    sch_tok_beat_s1,
    sch_tok_read_s2,
    sch_tok_replay_s2,
    sch_tok_seq_s2,
    sch_tok_beat_s2,
    \sch_queue_q[0] ,
    \sch_queue_q[1] ,
    \sch_queue_q[2] ,
    \sch_queue_q[3] ,
    \sch_queue_q[4] ,
    \sch_queue_q[5] ,
    \sch_queue_q[6] ,
    \sch_queue_q[7] ,
    \sch_fifo_data_q[0] ,
    \sch_fifo_data_q[1] ,
    \sch_fifo_data_q[2] ,
    \sch_fifo_data_q[3] ,
    \sch_fifo_tag_q[0] ,
    \sch_fifo_tag_q[1] ,
    \sch_fifo_tag_q[2] ,
    \sch_fifo_tag_q[3] 
  };

  assign {
    \sch_send_q.i ,
    \sch_queue_count_q.i ,
    \sch_gbn_q.i ,
    \sch_gbn_ptr_q.i ,
    \sch_gbn_start_q.i ,
    \sch_timer_q.i ,
    \sch_run_q.i ,
    \sch_retrain_q.i ,
    \sch_iss_beat_q.i ,
    \sch_iss_type_q.i ,
    \sch_iss_read_q.i ,
    \sch_iss_replay_q.i ,
    \sch_iss_seq_q.i ,
    \sch_occ_q.i ,
    \sch_rd_valid_q.i ,
    \sch_rd_seq_q.i ,
    \sch_rd_beat_q.i ,
    \sch_hold_valid_q.i ,
    \sch_hold_seq_q.i ,
    \sch_tok_valid_q.i ,
    \sch_tok_replay_q.i ,
    \sch_tok_valid_s1.i ,
    \sch_tok_valid_s2.i ,
    \sch_crc_q.i ,
    \sch_fifo_sof_q.i ,
    \sch_fifo_rd_q.i ,
    \sch_fifo_wr_q.i ,
    \sch_fifo_count_q.i ,
    \sch_out_valid_q.i ,
    \sch_out_sof_q.i ,
    \sch_ev_payload_q.i ,
    \sch_ev_nop_q.i ,
    \sch_ev_replay_q.i ,
    \sch_ev_req_sel_q.i ,
    \sch_ev_req_gbn_q.i ,
    \sch_ev_req_drop_q.i ,
    \sch_ev_expiry_q.i ,
    \sch_tok_read_s1.i ,
    \sch_tok_replay_s1.i ,
    \sch_tok_seq_s1.i ,
    \sch_tok_beat_s1.i ,
    \sch_tok_read_s2.i ,
    \sch_tok_replay_s2.i ,
    \sch_tok_seq_s2.i ,
    \sch_tok_beat_s2.i ,
    \sch_queue_q[0].i ,
    \sch_queue_q[1].i ,
    \sch_queue_q[2].i ,
    \sch_queue_q[3].i ,
    \sch_queue_q[4].i ,
    \sch_queue_q[5].i ,
    \sch_queue_q[6].i ,
    \sch_queue_q[7].i ,
    \sch_fifo_data_q[0].i ,
    \sch_fifo_data_q[1].i ,
    \sch_fifo_data_q[2].i ,
    \sch_fifo_data_q[3].i ,
    \sch_fifo_tag_q[0].i ,
    \sch_fifo_tag_q[1].i ,
    \sch_fifo_tag_q[2].i ,
    \sch_fifo_tag_q[3].i 
  } = kept_read;

  assign unreset = {
    sch_tok_type_s1,
    sch_tok_type_s2,
    sch_tok_read_s1,
    sch_tok_replay_s1,
    sch_tok_seq_s1,
    sch_tok_beat_s1,
    sch_tok_read_s2,
    sch_tok_replay_s2,
    sch_tok_seq_s2,
    sch_tok_beat_s2,
    \sch_queue_q[0] ,
    \sch_queue_q[1] ,
    \sch_queue_q[2] ,
    \sch_queue_q[3] ,
    \sch_queue_q[4] ,
    \sch_queue_q[5] ,
    \sch_queue_q[6] ,
    \sch_queue_q[7] ,
    \sch_fifo_data_q[0] ,
    \sch_fifo_data_q[1] ,
    \sch_fifo_data_q[2] ,
    \sch_fifo_data_q[3] ,
    \sch_fifo_tag_q[0] ,
    \sch_fifo_tag_q[1] ,
    \sch_fifo_tag_q[2] ,
    \sch_fifo_tag_q[3] 
  };

  assign types = {sch_tok_type_q, sch_tok_type_s1, sch_tok_type_s2};
  assign type_valids = {sch_tok_valid_q, sch_tok_valid_s1, sch_tok_valid_s2};
  assign line = {sch_out_tag_q, sch_out_data_q};

  assign beat_args = {sch_crc_start, sch_beat_s2};
  assign last_args = {sch_crc_q, sch_beat_s2[255:0]};
  assign crc_values = {sch_crc_beat, sch_crc_last};
  assign {\sch_crc_beat.i , \sch_crc_last.i } = crc_used;

endmodule

module acf_m43_harness (
    input wire clk,
    input wire rst_n,
    input wire line_tx_ready,
    input wire [9:0] txb_wr_seq,
    input wire txb_take_last,
    input wire [9:0] txb_base_seq,
    input wire txb_ack_moved,
    input wire [319:0] txb_rd_data,
    input wire [9:0] rxo_ack,
    input wire rxo_req_valid,
    input wire rxo_req_kind,
    input wire [9:0] rxo_req_seq,
    input wire rxo_link_up,
    input wire rxo_init_seen,
    input wire rxo_peer_ack_valid,
    input wire [9:0] rxo_peer_ack,
    input wire rxo_peer_req_valid,
    input wire rxo_peer_req_kind,
    input wire [9:0] rxo_peer_req_seq,
    input wire [15:0] cfg_replay_timeout,
    input wire [7:0] cfg_replay_limit,
    input wire reg_retrain_clear
);

  wire gold_line_tx_valid;
  wire gate_line_tx_valid;
  wire [319:0] gold_line_tx_data;
  wire [319:0] gate_line_tx_data;
  wire [44:0] gold_outputs;
  wire [44:0] gate_outputs;
  wire [1602:0] gold_kept;
  wire [1602:0] gate_kept;
  wire [1413:0] gold_unreset;
  wire [1413:0] gate_unreset;
  wire [5:0] gold_types;
  wire [5:0] gate_types;
  wire [2:0] gold_type_valids;
  wire [324:0] gold_line;
  wire [324:0] gate_line;
  wire [383:0] gold_beat_args;
  wire [383:0] gate_beat_args;
  wire [319:0] gold_last_args;
  wire [319:0] gate_last_args;
  wire [127:0] gold_crc_values;
  wire [127:0] gate_crc_values;
  wire [127:0] gate_crc_used;

  // The logic and ports of both copies read the original's kept registers,
  // which lets identical logic of the two merge. The mutant's own kept
  // registers are still loaded by its logic and asserted equal to the
  // original's in every step, so by induction from reset it reads exactly
  // what it would read alone.
  acf_m43_side #(
      .GATE(0)
  ) gold (
      .*,
      .line_tx_valid(gold_line_tx_valid),
      .line_tx_data(gold_line_tx_data),
      .outputs(gold_outputs),
      .kept(gold_kept),
      .kept_read(gold_kept),
      .unreset(gold_unreset),
      .types(gold_types),
      .type_valids(gold_type_valids),
      .line(gold_line),
      .beat_args(gold_beat_args),
      .last_args(gold_last_args),
      .crc_values(gold_crc_values),
      .crc_used(gold_crc_values)
  );

  acf_m43_side #(
      .GATE(1)
  ) gate (
      .*,
      .line_tx_valid(gate_line_tx_valid),
      .line_tx_data(gate_line_tx_data),
      .outputs(gate_outputs),
      .kept(gate_kept),
      .kept_read(gold_kept),
      .unreset(gate_unreset),
      .types(gate_types),
      .type_valids(),
      .line(gate_line),
      .beat_args(gate_beat_args),
      .last_args(gate_last_args),
      .crc_values(gate_crc_values),
      .crc_used(gate_crc_used)
  );

  // The mutant takes the original's CRC wherever its CRC unit sees the same
  // inputs. The units are combinational, so no value changes, and the solver
  // need not prove two XOR matrices equal.
  assign gate_crc_used[127:64] = (gate_beat_args == gold_beat_args) ?
      gold_crc_values[127:64] : gate_crc_values[127:64];
  assign gate_crc_used[63:0] = (gate_last_args == gold_last_args) ?
      gold_crc_values[63:0] : gate_crc_values[63:0];

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Reset first, from a common power-up state
  always @* begin
    if (!started) begin
      assume (!rst_n);
      assume (gold_unreset == gate_unreset);
    end
  end

  // Outputs
  always @* begin
    assert (gold_line_tx_valid == gate_line_tx_valid);
    assert (gold_outputs == gate_outputs);
    if (gold_line_tx_valid) assert (gold_line_tx_data == gate_line_tx_data);
  end

  // Invariants
  integer i;

  always @* begin
    assert (gold_kept == gate_kept);
    for (i = 0; i < 3; i = i + 1) begin
      if (gold_type_valids[i]) assert (gold_types[2*i+:2] == gate_types[2*i+:2]);
    end
    if (gold_line_tx_valid) assert (gold_line == gate_line);
  end

endmodule
