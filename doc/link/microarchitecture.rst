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
txb_take_last      1       the last beat of flit ``txb_wr_seq`` is taken in
                           this cycle (not registered, one gate from
                           ``tx_in_valid``)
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
                           header it is building (a pipeline register ANDed
                           with ``rxo_req_valid``); ``rxo_req_*`` shows the
                           next request from the second cycle after
rxo_link_up         1      the end is up
rxo_init_seen       1      a good INIT has been received
rxo_peer_ack_valid  1      pulse: a good payload flit or NOP from the peer
                           was decided while up, with its ack. The buffer
                           applies it, and the scheduler checks its next read
                           and the peer's request against the window after it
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
(a write of one to STATUS.RETRAIN), and ``reg_retrain_req``, which drives
``retrain_req``. Units to registers: ``sch_retrain``,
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

Units
-----

CRC
~~~

``acf_link_crc`` is combinational. The CRC register is linear in its state and
in the data fed to it, so each output bit is the parity of a fixed mask over
both. Constant functions build the masks at elaboration from powers of x
modulo the polynomial: a data bit with s bits fed after it adds
x^(CRC_W+s), and state bit b adds x^(b+DATA_W). Every user instantiates it
twice, once for a full beat and once for the covered part of the last beat.

Transmit buffer
~~~~~~~~~~~~~~~

The transmit buffer writes each protocol beat straight into the replay RAM in
the cycle it is taken, at row slot * FLIT_BEATS + beat, where the slot is the
low TX_W bits of ``txb_wr_seq``. A beat counter finds the last beat of a flit.
In that cycle ``txb_take_last`` tells the scheduler, which may already give
the flit a slot, and ``txb_wr_seq`` moves in the cycle after. Reads take two
cycles. The RAM wrapper registers the macro output, and we register the
output of its bank mux once more, so that the 8:1 mux over 320 bits does not
meet the scheduler's logic in one cycle.

``tx_in_ready`` is a flop. It is computed from the next value of
``txb_wr_seq``, the current base and the scheduler's hold, and is low when the
next slot to be written belongs to the oldest held flit (TX_FLITS flits held)
or to the flit under hold. Because the flop cannot see a hold that starts in
its own cycle, the scheduler must start a hold only on a flit that was not
released in the cycle before. In that cycle the full check already keeps the
slot closed, and from the next cycle on the hold check does. A released slot
takes beats from the cycle after ``txb_ack_moved``. The ack window test needs
two 10-bit subtractions and a compare. ``txb_base_seq`` and ``txb_ack_moved``
are registered. Two signals leave without a register: the ack error pulse,
so that the event stays within its budget, and ``txb_take_last``, for the
transmit latency (see Latency below).

Transmit scheduler
~~~~~~~~~~~~~~~~~~

The scheduler issues one beat a cycle into a short pipeline and decides the
content of a slot when it issues the slot's beat 0. A payload beat is read
from the replay buffer in the cycle after its issue and comes back two cycles
later (``TXB_RD_LAT``), where the header is merged into beat 0, the CRC is
carried along and put into the last beat, and the beat goes into the line
register or, when the line is not ready, into a four-entry FIFO in front of
it. NOP and INIT beats take the same path with a zero body, so every slot has
the same timing.

===== ============ ========================================================
Stage Cycle        Work
===== ============ ========================================================
issue ``i``        slot decision at beat 0, window and queue checks
read  ``i + 1``    ``sch_rd_*`` and ``sch_hold_*`` registered, buffer read
wait  ``i + 2``    beat in the buffer's output register
merge ``i + 3``    header from ``rxo_ack`` and ``rxo_req_*``, CRC, into the
                   line register or the FIFO
line  ``i + 4``    ``line_tx_*`` when the FIFO is empty
===== ============ ========================================================

A beat is issued only while fewer than five beats are between the issue
stage and the line. Three can be in the read pipeline and one in the line
register, so the FIFO never holds more than four, and ``line_tx_valid`` does
not depend on ``line_tx_ready`` anywhere. With the line ready the FIFO stays
empty and the slot is decided four cycles before its first beat leaves, as
late as the read latency allows.

Slot decision
^^^^^^^^^^^^^

The decision takes, in order, an INIT while ``rxo_link_up`` is low, the first
live entry of the selective queue, the next flit of a running go-back-N
replay, the flit at ``sch_send_seq`` when it is below ``txb_wr_seq`` or its
last beat is being taken (``txb_take_last``), or a NOP with seq
``sch_send_seq``. The first read of a replay issues in the cycle
after the decision, and the transmit buffer applies a peer ack at the end of
the cycle it sees it. So the decision checks every candidate against the held
window as it will stand in the read cycle: an ack on ``rxo_peer_ack`` in the
decision cycle is applied in advance, with the buffer's own window rule. This
is why the scheduler takes ``rxo_peer_ack_valid`` and ``rxo_peer_ack``. Every
first read then targets a held flit, and ``sch_hold_*`` names the flit from
its first read to its last, stalls included. The buffer's ready is computed
from the hold a cycle ahead, which keeps protocol beats out of the slot until
the cycle after the last read even if the flit is released meanwhile.

A go-back-N replay keeps its next flit and its start. When the peer has
released the flits in between, the replay jumps to the oldest held flit, and
it ends after the flit below ``sch_send_seq``. A go-back-N request for the
start of the running replay is ignored.

Selective queue
^^^^^^^^^^^^^^^

The queue holds ``REQ_DEPTH`` = 8 sequence numbers in flit order, oldest
first, as decided by the protocol model. Because the order is by distance from
``txb_base_seq``, the entries that an ack releases always form a prefix. They
leave the queue in the cycle of the ack, together with the entry picked for
the slot, by one shift. A new request that matches a remaining entry is
merged. Otherwise it is inserted at its place in flit order, or dropped and
counted when eight entries remain. A go-back-N request that starts a replay,
or a timer expiry, empties the queue.

Requests are checked against the window after the ack of the same header,
also in advance of the buffer. Within one cycle the slot decision comes
first, then the peer request, then the timer: an expiry overrides a go-back-N
request of the same cycle and empties the queue after a selective request,
without a count, because its replay covers every held flit. A request outside
the window is dropped and counted in any case.

Replay timer and retrain
^^^^^^^^^^^^^^^^^^^^^^^^

The timer counts cycles while ``sch_send_seq`` differs from ``txb_base_seq``.
It restarts on ``txb_ack_moved``, at an expiry and whenever nothing is
outstanding, and expires when it reaches ``REPLAY_TIMEOUT - 1`` or above, so
a timeout lowered while it runs expires at once instead of after a wrap. An
expiry starts go-back-N from the oldest flit still held after the ack of that
cycle. A saturating count of expiries since the ack last moved sets the
sticky ``sch_retrain`` when it reaches ``REPLAY_LIMIT``, and a set wins over
``reg_retrain_clear`` in the same cycle.

Header, CRC and events
^^^^^^^^^^^^^^^^^^^^^^

The header is built in the merge stage from ``rxo_ack``, ``rxo_init_seen``
and ``rxo_req_*`` of that cycle. ``sch_req_taken`` is high in that cycle when
the slot is a payload flit or NOP and ``rxo_req_valid`` is high, so it is the
AND of a pipeline register and the order unit's register rather than a flop
of its own. Two CRC matrices run in the merge stage: the full beat updates the
CRC register, and the last beat's covered part gives the CRC, inverted, into
its top ``CRC_W`` bits. Beat 0 carries tags into the FIFO, and the counter
events pulse one cycle after the line takes it. ``sch_ev_req_drop`` and
``sch_ev_expiry`` pulse one cycle after their cause.

Latency
^^^^^^^

A flit can take the slot decision in the cycle its last protocol beat is
taken, because the decision looks at ``txb_take_last`` as well as
``txb_wr_seq``. Beat 0 has been in the RAM for ``FLIT_BEATS - 1`` cycles by
then, and beat ``k`` is read ``k + 1`` cycles after the decision at the
earliest, so every beat is written before it is read. With the line ready the
first line beat then leaves four cycles after the last protocol beat: the
registered read request, the two-cycle read and the registered line output.
For example, a last beat taken in cycle 100 that meets a slot boundary is
decided in cycle 100, read in 101, merged in 103 and on ``line_tx`` in 104.
Otherwise the flit waits for the NOP slot in progress, up to
``FLIT_BEATS - 1`` cycles more (11 cycles in all at the default size, 5 at
the formal size).

The strobe is a path from ``tx_in_valid`` through one AND gate into the slot
decision, which it joins late, at the choice between a new flit and a NOP. It
does not reach the window arithmetic, the queue or the read address.

Receive check
~~~~~~~~~~~~~

The check unit does its work on the beat register, one cycle after the port.
A beat with SOF starts a flit, a beat without it continues the current flit,
and a beat outside a flit is a stray. A flag set by the first SOF after reset
keeps the rest of a flit cut by the reset out of the stray count. A flit ends
at its last beat or at the SOF that cuts it, and both enter the same two-stage
result path, so every started flit gets one result three cycles after the port
cycle of the beat that ended it.

At beat 0 the gate request is driven from the beat register, and the answer
is kept as the flit's written flag with its slot and header fields. Even beats
are staged, with the header field cleared on beat 0. Each odd beat writes the
pair as one row in the next cycle if the flit was written, with the CRC field
cleared on the last beat. Gaps therefore need no extra state, and a cut flit
leaves only the rows it completed, whose claim the order unit releases on the
bad result.

The CRC state register takes one full-beat matrix per beat, starting from all
ones at beat 0. The last beat goes through a second matrix over its
``LINE_W - CRC_W`` covered bits, whose output is registered with the received
CRC field. The compare, the final XOR and the poison and beat-count checks
follow in the next cycle. We split it this way to keep the matrix and the
64-bit compare out of one cycle.

======= ==========================================================
Cycle   Flit whose last beat is at the port in cycle L
======= ==========================================================
L + 1   beat register, last-beat matrix, last row staged
L + 2   last row written, CRC compared, verdict registered
L + 3   ``rxc_res_valid``
======= ==========================================================

Receive order
~~~~~~~~~~~~~

The order unit keeps the window in flops: D, H, and a valid, a claimed and a
requested bit per slot. Holes are not stored. Every cycle we derive them as
the slots between D and H whose valid bit is clear, and the same mask serves
the gate, the decision and the request picker.

The write gate is combinational from these registers, and a passing flit
claims its slot at the end of the gate cycle. The slot also goes into a claim
queue of four entries, and every result with the written bit pops it. We keep
the slot in the unit because the header fields of a bad result are not to be
trusted, yet a bad flit must still release its claim. At most three flits lie
between gate and result, when every beat is a SOF that cuts the flit before
it.

The decision reads the registers at the start of the result cycle and writes
valid, claimed, H and the request flags at its end. In the same cycle a later
flit may be gated and a delivery may start. The three never write the same
bit, because the gate refuses a claimed slot and delivery only clears a valid
one. A gate that sees the claim of a flit decided bad in that same cycle
fails, and its flit is handled as not written, which costs a request and
never data. Counter events and the peer's ack and request are registered one
cycle after the decision, four cycles after the port cycle of the flit's last
beat.

After reset a counter holds every flit off until its last beat is
``INIT_HOLDOFF`` cycles past the end of reset. It then stops for good, so a
later write of the register cannot start it again. The same decision cycle
flags the two signs of a reset of one end alone, a good INIT without
``init_seen`` while up and a good payload flit or NOP past the hold-off
before the first INIT. Each is registered with the other counter events and
sets its sticky bit in the register unit one cycle later, five cycles after
the flit's last beat.

Delivery starts in cycle x when valid[D] is set and the previous flit's rows
have all been read. It clears valid[D] and moves D at the end of x, and reads
rows x to x + FLIT_BEATS/2 - 1. The RAM output is registered once more into
the port, so the first transfer leaves in x + 2, six cycles after the last
line beat of a good in-order flit.

The ack and the request are picked two stages behind the window. Stage 1
registers the hole mask and the mask of holes not yet requested, rotated so
that bit 0 is the slot of D. Stage 2 finds the lowest set bit of each, with
an increment that isolates it and OR trees that encode it, because a priority
chain over 64 bits was the longest path. From that it forms the first missing
number (the first hole, or H), the ack one below it, and the request. The
request is go-back-N when one is due, then the request for H after a bad
flit, then the lowest unrequested hole. With SEL_EN clear, go-back-N takes the
place of either selective request while go-back-N is armed. Stage 1 reads the
requested bits as they will be after the current cycle. A request taken in
cycle t is therefore marked at the end of t, and the next one shows from
t + 2.

============== ============================================================
State          Meaning
============== ============================================================
requested      per slot: hole already asked for; zero outside [D, H], except
               at H after a request for H
h_due          a bad flit made a request for H due
gbn_due        a flit or NOP past the window made go-back-N due
gbn_armed      go-back-N may be made due (cleared when made due or taken,
               set at expiry)
timer          re-request timer
holdoff        cycles since reset, until the hold-off is over
============== ============================================================

A taken selective request marks its slot if the number still lies in [D, H].
A taken go-back-N marks every open hole, and H when none is open, so the holes
it covers are not asked for again one by one before the next expiry. A bad
flit makes the request for H due only when the end is up, no hole is open,
H - D < RX_FLITS and H is not yet marked, and the request is dropped if H
moves before it goes out. The re-request timer counts while a hole is open or
go-back-N is blocked, and restarts when the registered ack moves. An ack move
prevents an expiry in the same cycle. Expiry clears every requested bit and
arms go-back-N again.

Registers
~~~~~~~~~

The register unit follows the codec's APB timing. Read data, the error and
the counter capture are registered in the first access cycle and writes apply
in the second. Event pulses and CLEAR pass through one register in front of
the sixteen 48-bit counters, so every adder starts at a flop. An event
therefore shows in reads two cycles after its pulse, and a pulse in the same
cycle as a registered CLEAR is dropped. This leaves the units up to five
cycles from the port cycle under the 8-cycle rule. The sixteen counters fill
the 4-bit counter select exactly.
``reg_retrain_clear`` is registered and pulses in the cycle after the STATUS
write applies, because the replay-limit bit stays in the scheduler. The two
causes of a reset of one end alone, PEER_RESTART and NO_INIT, are sticky bits
of the register unit, set by their event pulses from the order unit (which
win over a clearing write in the same cycle). ``retrain_req`` is the OR of
the three bits, so it rises in the cycle after the event pulse.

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
