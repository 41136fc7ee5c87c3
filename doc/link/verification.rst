Accordion-FEC link layer verification
=====================================

The link layer is verified in four ways. The replay protocol was model-checked
in Murphi before the receive-order and scheduler RTL was written. Every unit
has a testbench of its own with an independent model. Two ``acf_link``
instances run back to back against a transaction-level reference model,
written from the specification alone, without the RTL. One
test runs the link through two codecs. Bound checkers carry the units'
invariants as concurrent assertions in every run. The link's tests are in the
regression list with the codec's (names starting ``link_``), and CI runs them
in the simulator.

Protocol models
---------------

``make model`` runs two Murphi models with Rumur, outside CI
(``dv/link/protocol/README.rst`` has the details and what they leave out).
The message-level model has both ends and both lines, with old flits in the
lines at reset, the INIT handshake, the replay buffer, selective and
go-back-N replay, the window with claims, holes and the requested bitmap,
corrupt headers that claim a slot, and both timers as free events. It checks
that every flit reaches the protocol layer once and in order, that no flit is
released before the peer holds it, that no valid or claimed slot is written,
``H - D <= RX_FLITS``, that no message arrives that a state does not expect,
and that there is no deadlock. Progress is Rumur's liveness property (from
every state, with the lines clean from then on, a state with every flit
delivered is reachable), at the smallest size only. The pipeline model has one
receiver cycle by cycle, with the gate, claim, decision and delivery timing
of the RTL, at ``FLIT_BEATS`` 2 and 3.

================ ====================================== ========== ========
Run              Sizes                                  States     Time
================ ====================================== ========== ========
msg-small-sel    TX 2, RX 2, 3 flits across the wrap,   5,151,514  31 s
                 two flits in the receiver, old flits
msg-small-gbn    the same, go-back-N only               849,374    4 s
msg-tx4-rx2      TX 4, RX 2, 3 flits, both modes        3,138,539  16 s
msg-tx4-rx4      TX 4, RX 4, 3 flits, both modes        3,639,050  28 s
msg-progress     TX 2, RX 2, liveness                   1,960,884  59 s
pipe-beats2      FLIT_BEATS 2                           368,546    8 s
pipe-beats3      FLIT_BEATS 3                           574,430    12 s
================ ====================================== ========== ========

``make model`` took 4 minutes 38 seconds on eight cores, compilation
included. No run found a fault in the
rules of the specification. What the modeller had to decide is in the
specification (the ack is one below the first claimed or empty slot, the
gate stays closed until the first INIT is decided, the selective queue is
kept in flit order, and the rules for the request for H). Each check was shown
to fail on a copy of the model with a planted fault (an ack that ignores
holes, a gate without the claim test, a receiver active before the INIT, no
clamp on H, an unwritten good flit marked valid, both timers removed).

The one counterexample on the protocol is an INIT with ``init_seen`` left in
the line from an earlier start when both ends reset: one end comes up on it
and the other never sees an INIT. The fix is the receive hold-off after reset
(``INIT_HOLDOFF``), which the model leaves out. The counterexamples and their
tests:

================================== ==========================================
Counterexample                     Test
================================== ==========================================
old INIT in the line at reset      ``link_murphi_old_init``,
                                   ``link_init_full_line``
gate without the claim test        ``link_murphi_cut_claim``
unwritten good flit marked valid   ``link_murphi_unwritten_good``,
                                   ``link_review_l2``
ack that ignores holes             ``link_review_l1``, and the ack check of
                                   every header in every top-level test
receiver active before the INIT    ``link_init_full_line``
no clamp of H                      ``link_review_l4``
both timers removed                ``link_err_expiry``, ``link_burst_resume``
reset of the end that came up      ``link_murphi_lone_start`` (A's new
first, during link start           INITs arrive bad at B),
                                   ``link_murphi_lone_start_init`` (they
                                   arrive good), each also ``_formal``
================================== ==========================================

Unit tests
----------

Each unit's testbench (``dv/link/unit``) has its own model and runs at the
default and the formal size (``LINE_W`` 32, ``FLIT_BEATS`` 2, ``SEQ_W`` 4,
four flits each way, CRC-8), most from a random initial state.

================== ==========================================================
Test               What it checks
================== ==========================================================
link_crc           the CRC matrix at both sizes and both data widths against
                   vectors from the Python ``crc`` package, which is first
                   checked against the CRC-64/WE check value, the CRC-8
                   check value (also from a bit-serial loop) and the
                   specification's two example flits
link_rx_check      every gate request, row write, result and stray event,
                   cycle by cycle, under bit flips, poison, cut flits, stray
                   beats, gaps and resets, with CRC verdicts from the
                   package (``_formal`` at the formal size)
link_rx_order      every delivery, ack, request and event against a window
                   model, with a model of the check unit in front and a peer
                   that answers the unit's requests, the hold-off boundary
                   and both retrain causes of a reset of one end alone
                   (``_small`` at the formal size, ``_long`` for 100,000
                   cycles)
link_tx_buf        every read beat against what was written, the ready rule
                   and the last-beat strobe cycle by cycle, acks in and out
                   of the window, holds on released flits (``_small`` at the
                   formal size)
link_tx_sched      every line beat against a slot-level model of the rules,
                   with a CRC checked first against package vectors, and the
                   best and worst transmit latency (``_formal`` at the
                   formal size)
link_regs          every register, access rule, counter capture, CLEAR and
                   reset, with counters preloaded near a carry and the wrap,
                   and the two retrain cause bits (set, write one to clear,
                   a cause in the cycle of the clear)
================== ==========================================================

Top-level testbench
-------------------

``dv/link/tb`` holds two ``acf_link`` instances, A and B, joined by two
channel models with a settable delay (round trips of about 40 to 400 cycles)
and random line-ready patterns. The channels break flits with bit flips,
poison, cut flits and stray beats, at random rates or in bursts, and can aim
at acks, requests, replays, NOPs and INITs. Every port of both ends is
recorded each cycle and checked 64 cycles later against the reference model
(``dv/link/model``): every payload flit offered at either end leaves the
other end exactly once, in order and bit-exact with the link's fields zero,
every flit sent has a correct CRC and a header that follows the rules (an ack
never covers a flit not received, a request only for a hole or H), and every
APB read matches the registers and the counters under the specification's
counter timing rule. Where the pipeline timing leaves a gate decision open
(a window that moves while the flit arrives), the model follows both
outcomes and checks the counters within the range they allow. The CRC
function of the model is checked first, in every test, against package
vectors made at test time. One script (``dv/link/scripts/gen_crc_vectors.py``)
makes the vectors of every link test that needs them. The same environment builds at the formal size
with ``+define+LINK_FORMAL_SIZE``.

The tests (``+TEST=`` names, regression names with ``link_`` in front):

================== ==========================================================
Group              Tests
================== ==========================================================
random             ``random``, ``random_saturated``, ``random_bursty``,
                   ``random_config`` (random timeouts, limits, SEL_EN and
                   channels), on several seeds and at the formal size
errors             ``err_crc``, ``err_poison``, ``err_cut``, ``err_stray``,
                   ``err_ignored``, ``err_dup``, ``err_past_window``,
                   ``err_req_drop``, ``err_queue_full``, ``err_ack``,
                   ``err_expiry``: one row each of the specification's error
                   table, with its counter
limits             ``full_replay`` (replay buffer full), ``wrap`` (several
                   times 1,024 flits), ``sel_toggle`` (SEL_EN off and on in
                   traffic), ``expiry_in_replay``, ``timer_idle``,
                   ``timer_after_replay``, ``timer_replay_cut``,
                   ``retrain``
link start         ``init_full_line`` (old flits, an old INIT among them, in
                   both lines at reset), ``init_lost_a``, ``init_lost_b``,
                   ``init_lost_both``, ``init_seen_lost_a``,
                   ``init_seen_lost_b``, ``reset_one``
one-end reset      ``restart_a_traffic``, ``restart_b_traffic`` (one end
                   reset alone in traffic), ``restart_a_idle``,
                   ``restart_b_idle`` (nothing outstanding),
                   ``restart_a_full``, ``restart_b_full`` (the other end's
                   replay buffer full), ``restart_skewed`` (both reset,
                   skewed by less than the hold-off margin, must not raise
                   retrain), each also at the formal size (``_formal``).
                   Each checks the cycle retrain rises at both ends against
                   the specification's bounds, the cause bits and counters,
                   and that both ends come up after a reset of both
review             ``review_l1``, ``review_l1_first``, ``review_l2``,
                   ``review_l3``, ``review_l4``
protocol models    ``murphi_cut_claim``, ``murphi_unwritten_good``,
                   ``murphi_old_init``, ``murphi_ack_hole``,
                   ``murphi_lost_request`` (formal size, beat by beat),
                   ``murphi_lone_start``, ``murphi_lone_start_init``
                   (both sizes, a round trip of about 400 cycles under
                   the reset hold-off). A comes up first and is reset
                   alone with its flit 0 in the line to B. B comes up on
                   that flit and delivers it once, A drops B's last INITs
                   and raises NO_INIT within the detection bound, and B
                   raises PEER_RESTART only where A's new INITs reach it.
                   A's new flits stay at A until both ends are reset
measurements       ``back_to_back``, ``latency`` (every phase of a flit's
                   last beat against the NOP slots, at both ends), ``rtt400``,
                   ``goodput_1e3``, ``goodput_1e2``, ``burst_resume``
housekeeping       ``house_regs``, ``house_first_access`` (an access in the
                   first cycle after reset), ``house_clear``,
                   ``house_reset_both``, ``house_reset_one``
================== ==========================================================

Codec loopback
--------------

``dv/link/loopback`` runs the link through two ``acf_top`` instances with
RS(542,512): two flits fill the 512 data symbols of a codeword. A testbench
adapter holds ``line_tx_ready`` low for the parity beat, frames codewords for
the encoder, drops the parity beat after the decoder, turns its poison into
line poison and marks SOF on beats 0 and 8. The channel puts 0 to 20 random
symbol errors into each codeword, weighted to 14 to 18, so about a quarter
of the codewords fail. Every payload flit must still arrive once and in
order, and traffic also stops after an odd number of flits (review finding
L3). ``link_loopback`` runs the default channel, ``_stall`` adds line stalls
and delay, ``_heavy`` and ``_light`` change the error weights.

Mutants
-------

Thirty rows of ``dv/mutants/mutants.tsv`` (m34 to m63) were drawn from the
link's RTL with ``draw.py --under rtl/link``, half in control logic, and run
against each unit's own test. 27 are killed, m48 and m62 change only the
width of a zero extension and are proved equivalent by eqy, and m43 is
waived: it changes the reset value of the scheduler's token type register,
which is written in every issue cycle before its valid bit rises and is
never read before.

Not run yet
-----------

* Line and branch coverage of the link's RTL, and its cover points. The
  testbench builds in Verilator, but the link's tests run in the simulator
  only until coverage joins CI.
* The formal proofs of the plan (in-order delivery with nothing lost, no
  held flit or slot overwritten, resumption within a bound) on two instances
  at the formal size, and so review finding L6.
* Layout, equivalence of a routed netlist and gate-level simulation of the
  link layer.
