Accordion-FEC link layer microarchitecture
==========================================

The link layer has six units. The transmit buffer takes flits from the
protocol layer and holds them for replay, and the transmit scheduler fills
every line slot with a replay, a new flit or a NOP, building the header and
the CRC on the way out. On the receive side the check unit frames line
beats, checks the CRC and writes each flit straight into the receive buffer,
and the order unit keeps the window, decides every flit, asks for replays and
delivers flits in order. The register unit holds the controls and counters.
The top level ``acf_link`` only connects them, and the shared definitions are
in ``rtl/include/acf_link_defs.vh``.

::

                 +--------------+  rd seq/beat  +--------------+
   tx_in  ------>| acf_link_    |<--------------| acf_link_    |-----> line_tx
   (valid/ready) | tx_buf       |-------------->| tx_sched     |  (valid/ready)
                 | replay RAM   |  beat, base,  | slot choice, |
                 +--------------+  wr seq       | header, CRC  |
                        ^                        +--------------+
                        | peer ack                  ^   ^ ack, request to send,
                        |                           |   | peer requests, link up
                 +--------------+  gate, rows,  +--------------+
   line_rx ----->| acf_link_    |-------------->| acf_link_    |-----> rx_out
                 | rx_check     |  flit result  | rx_order     |  (640 bits)
                 | framing, CRC |<--------------| window, RAM, |
                 +--------------+   gate ok     | delivery     |
                                                +--------------+
   APB4 <------> acf_link_regs (controls, status, counters)

Unit interfaces
---------------

Signals carry the prefix of the unit that drives them. All are registered
at their source unless the table says otherwise.

Transmit buffer to scheduler and back:

================== ======= ===================================================
Signal             Width   Meaning
================== ======= ===================================================
txb_wr_seq         SEQ_W   number of the next flit to be taken; every flit
                           below it is complete and can be sent
txb_base_seq       SEQ_W   oldest held flit
txb_ack_moved      1       pulse: ``txb_base_seq`` moved in this cycle
txb_rd_data        LINE_W  beat read ``TXB_RD_LAT`` = 2 cycles after its
                           request
sch_rd_valid       1       read request for one beat
sch_rd_seq         SEQ_W   flit of the read
sch_rd_beat        BEAT_W  beat of the read
sch_send_seq       SEQ_W   next flit not yet sent
sch_hold_valid     1       a flit is being read by the scheduler
sch_hold_seq       SEQ_W   that flit: its slot takes no protocol beat from
                           the scheduler's first read of it until the cycle
                           after its last read
================== ======= ===================================================

Receive order to transmit:

=================== ====== ===================================================
Signal              Width  Meaning
=================== ====== ===================================================
rxo_ack             SEQ_W  ack to send
rxo_req_valid       1      a request is due
rxo_req_kind        1      0 selective, 1 go-back-N
rxo_req_seq         SEQ_W  its sequence number
sch_req_taken       1      pulse: the scheduler put the request into the
                           header it is building; ``rxo_req_*`` shows the
                           next request from the second cycle after
rxo_link_up         1      the end is up
rxo_init_seen       1      a good INIT has been received
rxo_peer_ack_valid  1      pulse: a good payload flit or NOP from the peer
                           was decided while up, with its ack
rxo_peer_ack        SEQ_W  that ack
rxo_peer_req_valid  1      pulse with ``rxo_peer_ack_valid``: its header
                           held a request
rxo_peer_req_kind   1      request kind
rxo_peer_req_seq    SEQ_W  request sequence number
=================== ====== ===================================================

Receive check to receive order:

=============== =========== ==================================================
Signal          Width       Meaning
=============== =========== ==================================================
rxc_gate_valid  1           beat 0 of a flit whose type field is payload, one
                            cycle after it arrived (not registered here, it
                            comes from the beat register)
rxc_gate_seq    SEQ_W       its ``seq`` field
rxo_gate_ok     1           combinational answer in the same cycle: write
                            the flit. The slot is claimed at the end of the
                            cycle
rxc_wr_valid    1           write one 640-bit row of the receive buffer
rxc_wr_row      RX_ROW_W    slot times ``FLIT_BEATS/2`` plus the beat pair
rxc_wr_data     2*LINE_W    beats ``2k`` (low) and ``2k+1``, with the
                            header and CRC fields already zero
rxc_res_valid   1           flit result, three cycles after the port cycle
                            of its last beat (or of the beat that cut it)
rxc_res         RES_W       good, written, and the decoded header fields
                            (``RES_*`` in the definitions)
=============== =========== ==================================================

Registers to units: ``cfg_sel_en``, ``cfg_replay_timeout``,
``cfg_replay_limit``, ``cfg_req_timeout`` and the pulse ``reg_retrain_clear``
(a write of one to STATUS.RETRAIN). Units to registers: ``sch_retrain``,
``rxo_link_up`` and one event pulse per counter on the ``link_events`` bus,
at most one event per counter and cycle, each within 4 cycles of the event's
port cycle.

Receive pipeline
----------------

A line beat that arrives at the port in cycle ``a`` sits in the check unit's
beat register in cycle ``a + 1``. For beat 0, the order unit answers the
write gate in that same cycle from its registers and claims the slot at the
end of it. The row holding beats ``2k`` and ``2k + 1`` is written in the
cycle after beat ``2k + 1`` is in the register. The CRC verdict of a flit
whose last beat arrived in cycle ``L`` is registered at the end of ``L + 2``
and its result reaches the order unit in ``L + 3``, which reads its state and
writes the decision at the end of that cycle. The gate of the next flit
(cycle ``L + 2`` at the earliest) therefore reads the state before the
previous flit's decision is written, at every flit size. The claim bit is
what keeps the two apart.

Delivery reads ``valid[D]`` from its register in cycle ``x``, clears it and
moves D on at the end of ``x``, and reads the slot's rows in cycles ``x`` to
``x + FLIT_BEATS/2 - 1``. A new flit for the same slot is gated in ``x + 1``
at the earliest, and its row ``k`` is written no earlier than ``x + 2 + 2k``,
after the delivery has read it. The first transfer leaves in ``x + 2``, so a
good in-order flit's first transfer follows its last line beat by 6 cycles.

Storage
-------

Both buffers use the project's RAM wrapper, which tiles the ASAP7 128x64
one-read one-write register file in banks of 128 rows. The replay buffer is
1,024 rows of 320 bits (8 banks of 5 macros) and the receive buffer 256 rows
of 640 bits (2 banks of 10 macros). A single-port macro of twice the beat
width, read and written in alternate cycles, was the alternative for the
replay buffer. The smallest fit, 512 rows of 640 bits in six
``fakeram7_256x256`` macros, takes 16,758 um2 against 11,236 um2 for the 40
register files, so the register files were taken. Window bits, hole and
request bitmaps and the selective queue are flops.
