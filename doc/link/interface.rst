Accordion-FEC link layer interface specification
================================================

The link layer (``acf_link``) carries flits between a protocol layer and a
line of 320-bit beats, such as the Reed-Solomon codec of this adapter. The
transmit half numbers each payload flit, writes a header and a CRC into it,
keeps a copy, and sends it again when the peer asks. The receive half checks
every flit, stores good payload flits in a window, asks the peer for the ones
it missed, and hands each payload flit to the protocol layer exactly once and
in order. Acknowledgements and requests ride in the header of every flit going
the other way, so the block always works as a pair with a peer of its own
kind. This page defines what is seen at the ports and registers, and is meant
to be enough to write a reference model and a testbench from.

Build parameters
----------------

============ ====================== ======= ==================================
Parameter    Default                Formal  Meaning
============ ====================== ======= ==================================
LINE_W       320                    32      beat width of the line and
                                            protocol transmit ports
FLIT_BEATS   8                      2       beats per flit (even, power of 2)
SEQ_W        10                     4       sequence number width
TX_FLITS     128                    4       flits held for replay (power of 2)
RX_FLITS     64                     4       receive window (power of 2)
CRC_W        64                     8       CRC width
CRC_POLY     0x42F0_E1EB_A9EA_3693  0x07    CRC polynomial, top bit implied
============ ====================== ======= ==================================

The sizes must satisfy ``RX_FLITS <= TX_FLITS`` and
``RX_FLITS + 2 * TX_FLITS + 1 <= 2^SEQ_W``, and a build that breaks this stops
at elaboration. The shipped build is the default. The formal size exists for
proofs and uses a CRC-8 with the same initial value and final XOR rule.

A flit is ``LINE_W * FLIT_BEATS`` bits (2,560 at the default size) and one flit
slot on the line is ``FLIT_BEATS`` cycles. Sequence numbers are taken modulo
``2^SEQ_W``. Below, ``a - b`` on sequence numbers means ``(a - b) mod
2^SEQ_W``.

Ports
-----

Every port is synchronous to ``clk`` (360 MHz). ``rst_n`` is an asynchronous
active-low reset, released synchronously by the integrator, and resets the
whole block including the APB port.

=============== ===== ========== =============================================
Port            Dir   Width      Meaning
=============== ===== ========== =============================================
clk             in    1          clock
rst_n           in    1          asynchronous reset, active low
tx_in_valid     in    1          protocol transmit beat valid
tx_in_ready     out   1          the block takes the beat in this cycle
tx_in_data      in    LINE_W     protocol transmit beat
line_tx_valid   out   1          line transmit beat valid
line_tx_ready   in    1          the line takes the beat in this cycle
line_tx_sof     out   1          first beat of a flit
line_tx_data    out   LINE_W     line transmit beat
line_rx_valid   in    1          line receive beat valid
line_rx_sof     in    1          first beat of a flit
line_rx_data    in    LINE_W     line receive beat
line_rx_poison  in    1          the beat is known to be bad
rx_out_valid    out   1          protocol receive transfer valid
rx_out_sof      out   1          first transfer of a flit
rx_out_data     out   2*LINE_W   two beats of a flit
link_up         out   1          link start is complete (see Link start)
retrain_req     out   1          sticky retrain request, the OR of
                                 STATUS.RETRAIN, PEER_RESTART and NO_INIT
psel .. pslverr APB4             32-bit APB4 slave, 12-bit address,
                                 ``pprot`` ignored
=============== ===== ========== =============================================

Protocol transmit port
~~~~~~~~~~~~~~~~~~~~~~

A beat moves when ``tx_in_valid`` and ``tx_in_ready`` are both high. Every
``FLIT_BEATS`` beats taken since reset make one flit, so there is no start
marker. The protocol layer leaves the header field (the low 64 bits of the
first beat) and the CRC field (the top ``CRC_W`` bits of the last beat) free,
and the block ignores what they hold. ``tx_in_ready`` is low in reset, in the
first cycle after it, and while ``TX_FLITS`` flits are held. It may also be
low for a few cycles while the slot to be written is being replayed. It never
depends on ``tx_in_valid`` in the same cycle.

Line transmit port
~~~~~~~~~~~~~~~~~~

A beat moves when ``line_tx_valid`` and ``line_tx_ready`` are both high.
``line_tx_ready`` may fall at any cycle, also inside a flit, and the block
then holds the beat and its ``line_tx_sof`` until it is taken. Once
``line_tx_valid`` is high it stays high, with the same beat, until the beat
moves. From the end of reset the block sends a flit in every slot: the beats
of a flit follow each other whenever ``line_tx_ready`` is high, and the next
flit starts right after, so ``line_tx_valid`` is high in every cycle from
the eighth cycle after reset. ``line_tx_valid`` never depends on
``line_tx_ready`` in the same cycle.

Line receive port
~~~~~~~~~~~~~~~~~

There is no backpressure. A beat is taken in every cycle with
``line_rx_valid`` high. ``line_rx_sof`` marks the first beat of a flit, and
gaps of any length are allowed between and inside flits. ``line_rx_poison``
marks a beat known to be corrupt, for example a beat of a codeword that the
decoder could not correct. Framing is described under Receive.

Protocol receive port
~~~~~~~~~~~~~~~~~~~~~

There is no backpressure. A flit leaves as ``FLIT_BEATS / 2`` transfers in
consecutive cycles, ``rx_out_sof`` high on the first. Transfer ``k`` carries
beat ``2k`` in bits ``LINE_W-1:0`` and beat ``2k+1`` in bits
``2*LINE_W-1:LINE_W``. The header field and the CRC field read zero, and the
rest of the flit is exactly the payload that the peer's protocol layer handed
in. Flits may follow each other back to back.

Flit format
-----------

Beat ``b`` of a flit holds flit bits ``LINE_W*b + LINE_W-1`` down to
``LINE_W*b``. The header is the low 64 bits of beat 0 (flit bits 63:0) and
the CRC is the top ``CRC_W`` bits of the last beat (flit bits ``FLIT_W-1``
down to ``FLIT_W-CRC_W``). Everything in between is payload, 2,432 bits at
the default size. At the formal size the header is the low 32 bits of
beat 0.

Header fields
~~~~~~~~~~~~~

=========== ============= ===================================================
Field       Bits          Meaning
=========== ============= ===================================================
type        1:0           1 payload, 2 NOP, 3 INIT (0 is not sent)
init_seen   2             INIT only: this end has received a good INIT
req_valid   3             the header carries a replay request
req_kind    4             0 selective (resend flit req_seq only),
                          1 go-back-N (resend every held flit from req_seq)
seq         8+SEQ_W-1:8   payload: its sequence number. NOP: the number
                          the next new payload flit will get. INIT: 0
ack         see below     cumulative acknowledgement: every payload flit up
                          to and including ack has been received
req_seq     see below     sequence number of the request
=========== ============= ===================================================

``ack`` takes bits ``8+2*SEQ_W-1:8+SEQ_W`` and ``req_seq`` bits
``8+3*SEQ_W-1:8+2*SEQ_W``, so bits 17:8, 27:18 and 37:28 at the default size.
Bits 7:5 and every header bit above ``req_seq`` are sent as zero and ignored
on receipt. An INIT carries ``ack`` all ones and no request, and the receiver
reads only its ``type`` and ``init_seen``.

CRC
~~~

The CRC is CRC-64/WE: polynomial 0x42F0_E1EB_A9EA_3693 (ECMA-182), not
reflected, initial value and final XOR all ones. It covers every flit bit
except the CRC field, that is flit bits ``FLIT_W-CRC_W-1`` down to 0, header
included. They are fed as a byte string in which byte ``k`` holds flit bits
``8k+7`` down to ``8k``, byte 0 first, and each byte is fed from its most
significant bit, as in any software CRC-64/WE. The 312 message bytes of a
default flit therefore start with the header's low byte. The CRC value is
placed with its bit ``i`` at flit bit ``FLIT_W-CRC_W+i``. The check value of
CRC-64/WE (over the ASCII string ``123456789``) is 0x62EC_59E3_F1A4_F00A.

Two examples at the default size, with the header as a 64-bit number and
every other payload bit zero unless given:

* NOP, seq 5, ack 1023, no request: header 0x0000_0000_0FFC_0502, CRC
  0xF338_5BC4_DC8E_334C.
* Payload flit with seq 3, ack 6 and a selective request for 2, whose
  payload byte ``k`` (8 to 311) holds ``k mod 256``: header
  0x0000_0000_2018_0309, CRC 0xDF78_E646_BA72_5FE9.

A flit with random corruption passes this CRC with a probability of about
``2^-64`` (5.4e-20). Such a flit, whose header may then be anything, is not
handled beyond the strength of the CRC.

Link start
----------

Both ends are reset together, as after link training, but the line may still
hold flits sent before the reset. Their sequence numbers and CRCs look valid
to a receiver that has just restarted, so each end starts with a handshake.

After reset the transmit half sends INIT flits in every slot, with
``init_seen`` set once its own receive half has received a good INIT. The
receive half ignores every flit whose last beat arrives within
``INIT_HOLDOFF`` cycles of the end of reset (in cycles 0 to
``INIT_HOLDOFF - 1``, where cycle 0 is the first with ``rst_n`` high), and
after that every flit until its first good INIT. It counts the ignored ones,
good or bad (RX_IGNORED or RX_BAD). The hold-off must be at least the line's
one-way delay, and at least the round trip for the reset of one end alone
described below. Without it,
an INIT from the previous start that is still in the line would be taken as
the peer's first INIT, and the old payload flits behind it would be
delivered. The protocol model found the other outcome of such an INIT: an
end that comes up on it may start traffic that the peer, still waiting for
an INIT, ignores, so the link hangs until retrain. An end is up, and
``link_up`` is high, once its receive half has received a good INIT with
``init_seen`` set, or any good payload flit or NOP after its first good INIT.
That payload flit or NOP is then handled as in normal traffic. From the slot
after the end is up its transmit half sends payload flits and NOPs. INITs
received after that are ignored and counted in RX_IGNORED. A good INIT
without ``init_seen`` that comes after the first good INIT but before the
end is up changes nothing and is not counted. A good flit whose type field is
0 is counted in RX_IGNORED before the first good INIT and is ignored without
a count after it. Both sequence
spaces start at 0 and the receive window at D = H = 0, so the first ack sent
is all ones.

A reset of one end alone is not a supported way to restart the link, but
each end notices it at once and raises ``retrain_req``, so that the
integrator can reset both ends. Two facts make this possible. The peer's
``init_seen`` bit never goes from 1 back to 0 without a reset, and the peer
sends payload flits and NOPs only after it has received our INIT. So:

* An end that is up and receives a good INIT with ``init_seen`` clear knows
  that the peer has restarted. It sets STATUS.PEER_RESTART and counts the
  INIT in PEER_RESTARTS.
* An end whose hold-off is over, that has not yet received a good INIT, and
  that receives a good payload flit or NOP knows that the peer did not
  restart with it. It sets STATUS.NO_INIT and counts the flit in NO_INIT.

Both flits are also ignored and counted in RX_IGNORED, like every INIT after
link up and every flit before the first good INIT. ``retrain_req`` rises
within 6 cycles of the last beat on ``line_rx`` of such a flit. A good INIT
with ``init_seen`` set that arrives after link up is normal at a start and
is only counted in RX_IGNORED.

When end B alone is reset, with both lines ready and clean and a one-way
delay of ``d`` cycles from B's ``line_tx`` to A's ``line_rx``, this gives two
bounds, counted from the cycle B's reset ends. A raises ``retrain_req``
within ``d + FLIT_BEATS + 14`` cycles, on B's first INIT. B raises it within
``INIT_HOLDOFF + FLIT_BEATS + 7`` cycles, on the first flit from A whose last
beat arrives after B's hold-off. A keeps whatever it holds, its replay timer
runs as usual, and neither end comes up until both have been reset.

At a reset of both ends, the hold-off must cover the one-way delay plus the
time by which the peer's reset ends after this end's. A shorter hold-off
lets a payload flit or NOP that the peer sent before its reset arrive after
the hold-off and set NO_INIT. An end that receives the peer's INIT while it
is still up, before its own reset, may set PEER_RESTART, which its own reset
then clears. From the end of the later reset, neither end raises
``retrain_req``.

A reset of one end alone during link start needs more. Say A is up and B,
which has received A's INIT, is not, when A alone is reset. B still sends
INITs with ``init_seen`` set, and takes A's new INITs without the bit as
normal at a start. If the hold-off ended before those INITs of B stopped
arriving, A could come up on one, while B came up on a payload flit that A
sent before its reset. Both ends would then number from 0 in different
starts, and A's first new flit would be discarded as a duplicate. The
protocol model found this case. B sends INITs only until a flit from A
brings it up, and every flit A sent before its reset reaches B within the
one-way delay, so the INITs in question reach A within a round trip of its
reset. The hold-off must therefore cover the round trip plus the reset
skew, which the reset value of 1,024 cycles does for the 400-cycle round
trip of the plan. A then drops them, takes B's first payload flit or NOP
after the hold-off and sets NO_INIT.

Transmit
--------

Intake and numbering
~~~~~~~~~~~~~~~~~~~~

Each flit taken from the protocol port gets the next sequence number, from
0 after reset, and is held in the replay buffer. It can be sent once its last
beat is in (store and forward). The held flits are those from the oldest not
yet acknowledged one up to the last one taken, at most ``TX_FLITS``.

Slot choice
~~~~~~~~~~~

Each flit slot is chosen as soon as at most four earlier beats (at the
default size, the last beats of the flit before it) still wait for
``line_tx``. The transmit half picks, in this order:

#. before the end is up, an INIT;
#. the oldest entry of the selective replay queue;
#. the next flit of a running go-back-N replay;
#. the oldest flit not yet sent;
#. a NOP.

So no slot is left empty while the line is ready. A replayed flit keeps its
sequence number and payload and gets a new header and CRC. The header (ack,
request and ``init_seen``) is built three cycles after the slot is chosen,
before the line takes beat 0, and the finished beats then wait while
``line_tx_ready`` is low. Under backpressure a header can therefore be older
than the cycle in which it leaves. Every payload flit and NOP carries the ack
of the receive half as it stands when its header is built, and at most one
request (see Requests). A NOP never takes a sequence number and is never
stored.

Acknowledgement
~~~~~~~~~~~~~~~

The ack of a good payload flit or NOP from the peer is applied no later than
6 cycles after its last beat arrives on ``line_rx``. With ``base`` the oldest held flit and ``next`` the
next flit not yet sent, an ack ``a`` with ``a - (base - 1) <= next - base``
releases every flit up to ``a``, and the ack has moved when it released at
least one. Any other ack is ignored and counted in ACK_ERRS. Released slots
take new flits from the cycle after.

Replay requests from the peer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request from a good header is applied after that header's ack. A request
for a flit that is not held (already released, or not yet sent: outside
``[base, next)``) is dropped and counted in REQ_DROPS.

A selective request for a held flit is put in the selective queue, which
holds ``REQ_DEPTH`` = 8 sequence numbers in flit order, so the oldest flit is
replayed first whatever the order of the requests. A request for a flit
already queued is merged with it. An ack that releases queued flits removes
them from the queue in the cycle it is applied. A request that finds eight
entries left after that cycle's releases and pick is dropped and counted in
REQ_DROPS, and the receiver asks again after its ``REQ_TIMEOUT``.

A go-back-N request for a held flit ``r`` empties the selective queue and
starts a replay of every held flit from ``r`` up to ``next - 1``, in order,
ending any replay in progress. If a go-back-N replay that started at ``r`` is
still running, the request is ignored, without a count. A replay ends after
flit ``next - 1``. Flits released meanwhile are skipped.

Replay timer and retrain
~~~~~~~~~~~~~~~~~~~~~~~~

The replay timer counts cycles while any flit is sent and not acknowledged.
It restarts when the ack moves and at each expiry, and stops at zero when
every sent flit has been acknowledged. It expires when it reaches
``REPLAY_TIMEOUT`` (0 acts as 1), so an expiry comes ``REPLAY_TIMEOUT`` to
``REPLAY_TIMEOUT + 8`` cycles after the last beat of the flit whose ack last
moved, and the first beat of its replay leaves within ``2 * FLIT_BEATS + 8``
cycles of the expiry while the line is ready. An expiry is counted in EXPIRIES, empties
the selective queue and starts a go-back-N replay from the oldest held flit,
also when a replay is running. After ``REPLAY_LIMIT`` expiries in a row
without the ack moving (0 acts as 1), STATUS.RETRAIN and ``retrain_req`` are
set and stay set until software clears them, and the block goes on replaying.

Receive
-------

Framing
~~~~~~~

A beat with ``line_rx_sof`` starts a flit, and the next ``FLIT_BEATS - 1``
beats without it complete the flit. A beat with SOF that comes before the
current flit is complete cuts that flit, which is bad, and starts a new one.
A beat without SOF outside a flit is dropped and counted in STRAY_BEATS, but
beats before the first SOF after reset are dropped without a count, because
they are the rest of a flit cut by the reset.

A flit is good when it has exactly ``FLIT_BEATS`` beats, no beat has
``line_rx_poison`` set and its CRC matches. A bad flit's header is never
used.

Window
~~~~~~

The receive half keeps D, the next sequence number to deliver, and H, one
past the highest sequence number seen. Each of the ``RX_FLITS`` slots holds
one flit, flit ``s`` in slot ``s mod RX_FLITS``, and has a valid and a claimed
bit. A hole is a sequence number in ``[D, H)`` whose slot is not valid.
Always ``H - D <= RX_FLITS``, and every flit that a correct peer can send has
``s - D`` in ``[0, RX_FLITS + TX_FLITS)`` or in ``[2^SEQ_W - TX_FLITS,
2^SEQ_W)``, so a flit is always in one of three ranges:

============ ================================================ ==============
Range        ``s - D``                                        Name
============ ================================================ ==============
window       ``0`` to ``RX_FLITS - 1``                        in window
past         ``RX_FLITS`` to ``2^SEQ_W - TX_FLITS - 1``       past window
behind       ``2^SEQ_W - TX_FLITS`` to ``2^SEQ_W - 1``        behind D
============ ================================================ ==============

Write gate
~~~~~~~~~~

Beats are written into the receive buffer as they arrive, before the CRC is
known, so the write is gated once, at beat 0, from the header as received.
The gate passes when the header's type is payload, the end's first good
INIT has been decided before that cycle, ``seq`` is in the window at that
cycle, and the slot is neither valid nor claimed. A payload flit whose beat 0
arrives while the first INIT is still being checked is therefore not written,
and is handled as a good flit that was not written. A flit that passes claims its slot in that cycle
and writes all its beats there, and only a flit that was written can become
valid. When the flit has been checked, a good written flit's slot becomes
valid and a bad one's claim is released. A second copy of a flit that is
still being checked therefore finds the slot claimed and is not written.

Rules for a good flit
~~~~~~~~~~~~~~~~~~~~~

These apply once the end is up. Every good payload flit or NOP first hands
its ack and request to the transmit half. Then, for a payload flit with
sequence number ``s``:

================================== ===========================================
Case                               Outcome
================================== ===========================================
written (gate passed)              slot becomes valid. If ``s >= H``, every
                                   number from H to ``s - 1`` is a hole and
                                   ``H = s + 1``
not written, behind D, or in       duplicate: discarded, RX_DUPS
``[D, H)``
not written, in                    discarded, RX_DISCARDS. Every number from
``[H, D + RX_FLITS)``              H to ``s`` is a hole (``s`` included) and
                                   ``H = s + 1``
past window                        discarded, RX_DISCARDS. Every number from
                                   H to ``D + RX_FLITS - 1`` is a hole,
                                   ``H = D + RX_FLITS``, and a go-back-N
                                   request is due (see Requests)
================================== ===========================================

A written flit cannot lie behind D when it is decided, because D stops at
its slot until the slot is valid. The second and third rows arise when the
gate saw the slot claimed by an earlier copy, or saw the flit outside a
window that has since moved on (see Events in one cycle).

For a NOP with seq ``N``: if ``N - D`` is at most ``RX_FLITS`` and ``N`` is
past H, every number from H to ``N - 1`` is a hole and ``H = N``. If ``N - D``
is above ``RX_FLITS`` and the NOP is not behind D, it is handled as a payload
flit past the window (without a discard count). Otherwise it changes nothing.

A good INIT after the end is up is ignored and counted in RX_IGNORED. A bad
flit changes no window state and is counted in RX_BAD. If no hole is open,
``H - D < RX_FLITS`` and H is not marked requested, it makes a request for H
due and marks H requested (see Requests). The mark is cleared when H moves
and when the re-request timer expires, so a run of bad flits asks for H only
once.

Requests
~~~~~~~~

Every outgoing payload flit and NOP header carries at most one request,
chosen when the header is built, in this order:

#. a go-back-N request, when one is due, from the first hole or from H when
   no hole is open;
#. a selective request for H after a bad flit, when one is due;
#. a selective request for the lowest hole not yet requested.

A request goes out once and then is no longer due. A taken selective request
marks its number requested only if it still lies in ``[D, H]``, and a request
for H is dropped if H moves before its header is built. Each hole is requested
once, and a selective request for H after a bad flit marks H as requested, so
a hole at H found later is not requested again. A go-back-N request is made
due by a flit or NOP past the window, and at most once until the re-request
timer next expires. When a go-back-N request goes out, every open hole is
marked requested, because the replay will carry them all. Requests sent are
counted in REQ_SEL and REQ_GBN.

We do not send go-back-N merely because many holes are open. The window
holds at most ``RX_FLITS`` holes, each is asked for in one header, and a
window that overflows already triggers go-back-N.

The re-request timer counts cycles while a hole is open or go-back-N is
blocked by the once-per-timeout rule. It restarts when the ack sent moves and
at each expiry (an ack that moves in the cycle of an expiry prevents it), and
expires when it reaches ``REQ_TIMEOUT`` (0 acts as 1). At expiry every open hole counts as not requested again, so
they are asked for again, lowest first, and go-back-N is allowed again. The
timer is shared by all holes, so a hole opened shortly before an expiry is
asked for again early, and its flit may arrive twice (the second copy is a
duplicate). One timer per slot would avoid that at the cost of
``RX_FLITS`` counters.

When CTRL.SEL_EN is clear, the receive half never sends a selective request.
Wherever it would make a selective request due, a go-back-N request is due
instead, under the same once-per-timeout rule. The transmit half still serves
selective requests from its peer. SEL_EN can be changed at any time and
takes effect with the next header.

Acknowledgement sent
~~~~~~~~~~~~~~~~~~~~

The ack sent is one below the first hole, or ``H - 1`` when no hole is open.

Delivery
~~~~~~~~

Whenever slot D is valid, the flit is sent to the protocol port, the slot's
valid bit is cleared and D moves on. A flit whose slot becomes valid while
the flit before it is still leaving follows it back to back. The delay from
the line is given under Targets.

Events in one cycle
-------------------

Where two events meet on one slot, pointer or resource, the outcome is:

* A flit whose ``seq`` enters the window while it arrives, because D moves
  on between its beat 0 and its last beat, was gated at beat 0 and is
  discarded by the rules above. It becomes a hole and is requested.
* A second copy of a flit whose first copy is still being checked finds the
  slot claimed and is discarded. If the first copy turns out bad, the flit is
  a hole and is requested again at the next re-request timer expiry.
* An ack and a request in one header: the ack is applied first and the
  request is checked against the window that remains.
* A replay timer expiry during a replay restarts go-back-N from the oldest
  held flit. An expiry and a peer go-back-N or selective request in one
  cycle: the expiry wins, and the request is dropped without a count, because
  the replay covers every held flit. An ack that moves in the cycle the timer would expire prevents the
  expiry.
* A protocol beat into a slot released by an ack: the slot takes beats from
  the cycle after the release.
* A write of one to STATUS.RETRAIN in the cycle the limit is reached: the
  bit stays set. The same holds for STATUS.PEER_RESTART and STATUS.NO_INIT
  and the flits that set them.
* A counter event in the cycle of a CLEAR write: the event is counted or not
  (the order is free).

Errors
------

==================================== ======================================== =============
Case                                 Outcome                                  Counter
==================================== ======================================== =============
bad CRC, poison, or flit cut by SOF  bad flit: no window change, request for  RX_BAD
                                     H if no hole is open
beat without SOF outside a flit      dropped                                  STRAY_BEATS
good flit before the first good INIT ignored                                  RX_IGNORED
good INIT after link up              ignored                                  RX_IGNORED
good INIT without ``init_seen``      ignored, sticky retrain request          RX_IGNORED,
after link up                        (PEER_RESTART)                           PEER_RESTARTS
good payload flit or NOP after the   ignored, sticky retrain request          RX_IGNORED,
hold-off, before the first good INIT (NO_INIT)                                NO_INIT
duplicate payload flit               discarded                                RX_DUPS
payload flit past the window         discarded, go-back-N from the first hole RX_DISCARDS
payload flit not written by the gate discarded, becomes a hole                RX_DISCARDS
corrupt header that passes the CRC   not handled (about ``2^-64``)            none
request for a flit not held          dropped                                  REQ_DROPS
selective queue full                 request dropped                          REQ_DROPS
ack outside the sent window          ignored                                  ACK_ERRS
replay buffer full                   ``tx_in_ready`` low                      none
replay timer expiry                  go-back-N from the oldest held flit      EXPIRIES
REPLAY_LIMIT expiries in a row       sticky retrain request                   EXPIRIES
==================================== ======================================== =============

Registers
---------

The APB4 slave follows the codec's conventions. Every access takes one wait
state: ``pready`` is low in the first access cycle and high in the second,
and a read returns the value held in its first access cycle. Unmapped
addresses return ``pslverr`` with read data zero, and writes to them have no
effect. Writes to read-only registers are ignored without an error.
``pstrb`` masks the bytes of writable registers. Address bits 1:0 are
ignored. Counters are 48 bits wide and read as a low word and a high word
(bits 47:32). Reading a low word captures the whole counter into one capture
register shared by all counters, and a read of any high word returns the
upper bits captured by the most recent low-word read. Counters wrap.

======= ================ ====== ==============================================
Offset  Name             Access Contents
======= ================ ====== ==============================================
0x000   ID               RO     0xACF1_0100: [31:16] block code 0xACF1,
                                [15:8] major 1, [7:0] minor 0
0x004   PARAMS           RO     [7:0] FLIT_BEATS, [15:8] SEQ_W,
                                [23:16] log2 TX_FLITS, [31:24] log2 RX_FLITS
0x008   CTRL             RW     [0] SEL_EN (reset 1), [1] CLEAR (writing 1
                                clears every counter, reads 0)
0x00C   STATUS           mixed  [0] RETRAIN (RW1C), replay limit reached,
                                [1] LINK_UP (RO), [2] PEER_RESTART (RW1C),
                                [3] NO_INIT (RW1C)
0x010   REPLAY_TIMEOUT   RW     [15:0] cycles, reset 1024
0x014   REPLAY_LIMIT     RW     [7:0] expiries, reset 8
0x018   REQ_TIMEOUT      RW     [15:0] cycles, reset 512
0x01C   INIT_HOLDOFF     RW     [15:0] cycles after reset in which every
                                received flit is ignored, reset 1024. It
                                must cover the round trip plus the reset
                                skew. The register is read afresh in every
                                cycle while the hold-off runs, so a write
                                during it shortens or lengthens it. Once the
                                hold-off is over, a write changes only the
                                value read back, because the hold-off runs
                                again only after a reset, which also
                                returns the register to 1024.
0x040   TX_PAYLOAD       RO     payload flits sent for the first time
0x048   TX_NOPS          RO     NOP and INIT flits sent
0x050   TX_REPLAYS       RO     payload flits sent again
0x058   RX_DELIVERED     RO     flits delivered to the protocol port
0x060   RX_BAD           RO     bad flits received
0x068   RX_DUPS          RO     duplicate payload flits discarded
0x070   REQ_SEL          RO     selective requests sent
0x078   REQ_GBN          RO     go-back-N requests sent
0x080   REQ_DROPS        RO     peer requests dropped
0x088   EXPIRIES         RO     replay timer expiries
0x090   ACK_ERRS         RO     peer acks outside the sent window
0x098   STRAY_BEATS      RO     stray line beats counted
0x0A0   RX_IGNORED       RO     good flits ignored before link start, and
                                INITs after it
0x0A8   RX_DISCARDS      RO     good payload flits discarded past the
                                window or not written by the gate
0x0B0   PEER_RESTARTS    RO     good INITs without ``init_seen`` after link up
0x0B8   NO_INIT          RO     good payload flits and NOPs after the
                                hold-off and before the first good INIT
======= ================ ====== ==============================================

Each counter's high word sits 4 bytes above its low word. Fields not listed
read zero.

Counter timing. Each event has a port cycle: the cycle its flit's beat 0
is taken on ``line_tx`` for TX_PAYLOAD, TX_NOPS, TX_REPLAYS, REQ_SEL and
REQ_GBN; the cycle of the SOF transfer on ``rx_out`` for RX_DELIVERED; the
cycle of the flit's last beat on ``line_rx`` (or of the beat that cut it)
for RX_BAD, RX_DUPS, RX_IGNORED, RX_DISCARDS, PEER_RESTARTS, NO_INIT,
REQ_DROPS and ACK_ERRS; and the
beat's cycle for STRAY_BEATS. A counter moves 2 to 7 cycles after
its event's port cycle, so a read includes every event whose port cycle is
at least 8 cycles before the read's first access cycle, and none whose port
cycle is after it. EXPIRIES has no port cycle and follows the same rule
with respect to the cycle the transmit half starts the replay, which is not
visible. A CLEAR write clears every event whose port cycle is at least 8
cycles before the write's first access cycle, and no event whose port cycle
is after its second access cycle.

Reset
-----

Reset of the block clears all of its state: both sequence spaces, both
buffers, the window, the timers, the retrain request, the counters and the
registers, which return to their reset values. The outputs are low during
reset and in the first cycle after it, up to the first rising edge of
``clk`` at which ``rst_n`` is high. From that edge ``tx_in_ready`` and the
APB port's outputs can change. The line port starts sending INITs
within 8 cycles. The APB port returns ``pready`` only for accesses that
start after reset ends, and an access that starts in the first cycle after
reset completes normally. Flits that the protocol layer offered but that were
not acknowledged are lost, and no partial flit leaves either port after
reset.

Targets
-------

These are the figures the design is built for, with the make targets that
measure them named in the README.

* Flits back to back at one beat per cycle each way, at 360 MHz.
* On an idle line, the first line beat of a flit follows its last protocol
  beat within 4 cycles. Both are counted as the cycles in which the beats
  are taken, with the line ready throughout. Because a NOP fills every idle
  slot, the figure holds where the flit's last beat comes just as a slot
  boundary is reached with nothing under way, which is the best of the
  ``FLIT_BEATS`` phases against the NOP slots. At the other phases the flit
  waits for the NOP in progress, up to ``FLIT_BEATS - 1`` cycles more, and
  that wait is reported beside the target.
* A good flit whose predecessors have all arrived has its first delivered
  transfer within 6 cycles of its last line beat or, when the flit before it
  has not left by then, in the cycle after that flit's last transfer. A flit
  that arrives while the backlog behind a filled hole drains therefore
  leaves right behind it.
* With no errors and a round trip of up to 400 cycles, every slot carries
  payload while the protocol layer offers it.
* Saturated traffic, round trip 400 cycles, independent bad flits each way:
  delivered payload at least 99% of the error-free figure at a flit error
  rate of 1e-3 and at least 90% at 1e-2.
* Delivery resumes within two round trips plus ``REQ_TIMEOUT`` after the last
  error of a burst, while the ack and request path is clean.

The round trip is counted from a flit's first beat leaving ``line_tx`` to the
first beat, on this instance's ``line_rx``, of a peer flit whose header can
answer it.
