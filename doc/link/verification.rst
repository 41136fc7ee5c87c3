Accordion-FEC link layer verification
=====================================

The link layer is verified in five ways. The replay protocol was
model-checked in Murphi before the receive-order and scheduler RTL was
written. Every unit has a testbench of its own with an independent model.
Two ``acf_link`` instances run back to back against a transaction-level
reference model, written from the specification alone, without the RTL, and
one test runs the link through two codecs. SymbiYosys proves the units'
invariants and, at bounded depth, delivery in order on two instances. Bound
checkers carry the same properties as concurrent assertions in every unit
and top-level test. The link's tests are in the regression list with the
codec's (names starting ``link_``). CI runs them in Verilator, which
measures the link's line and branch coverage and its cover points, except
for the codec loopback, which runs in the simulator.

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
msg-small-sel    TX 2, RX 2, 3 flits across the wrap,   5,151,363  166 s
                 two flits in the receiver, old flits
msg-small-gbn    the same, go-back-N only               849,112    72 s
msg-tx4-rx2      TX 4, RX 2, 3 flits, both modes        3,138,569  159 s
msg-tx4-rx4      TX 4, RX 4, 3 flits, both modes        3,639,080  143 s
msg-progress     TX 2, RX 2, liveness                   1,960,890  144 s
msg-lone-sel     TX 2, RX 2, 3 flits, resets of one     4,698,262  131 s
                 end (also of the end that came up
                 first) and skewed resets of both,
                 round-trip hold-off
msg-lone-gbn     the same, go-back-N only               855,932    24 s
msg-lone-detect  the same with 2 flits, both modes,     1,625,614  48 s
                 detection liveness
pipe-beats2      FLIT_BEATS 2                           368,546    36 s
pipe-beats3      FLIT_BEATS 3                           574,430    57 s
================ ====================================== ========== ========

The times are of one ``make model`` run with two checker threads a run, on
a machine loaded by other jobs, which took 22 minutes 48 seconds in all.
Before the three lone-reset runs were added, ``make model`` took 4 minutes
38 seconds on eight idle cores. The lone-reset runs add a reset of one end
at any time, with old flits of both directions in the lines, a skewed reset
of both, and the two retrain causes, after which the model resets both ends
as the integrator would. They check that every lone reset made while the
peer is up is detected (a liveness property like msg-progress), that no
cause is raised without a lone reset, that the protocol layer never gets
flits from two starts of its peer, and the data checks above up to the
detection. The hold-off is modelled as a round trip: the reset end drops
every flit its peer sent before the peer decided the first flit sent after
the reset. Each new check failed on a copy of the model with a planted fault
(both detection rules removed, no hold-off at a lone reset, an end that
drops back to waiting on a bad flit, a hold-off that misses the skew, an
end that comes up on traffic instead of raising NO_INIT).
No run of the first seven found a fault in the
rules of the specification. What the modeller had to decide is in the
specification (the ack is one below the first claimed or empty slot, the
gate stays closed until the first INIT is decided, the selective queue is
kept in flit order, and the rules for the request for H). Each check was shown
to fail on a copy of the model with a planted fault (an ack that ignores
holes, a gate without the claim test, a receiver active before the INIT, no
clamp on H, an unwritten good flit marked valid, both timers removed).

The models found two faults in the protocol. The first is an INIT with
``init_seen`` left in the line from an earlier start when both ends reset:
one end comes up on it and the other never sees an INIT. The fix is the
receive hold-off after reset (``INIT_HOLDOFF``). The second came with the
lone resets: when the end that came up first is reset alone before its peer
is up, and every INIT it sends without ``init_seen`` is lost, it can come up
on one of the peer's last INITs while the peer comes up on its old flit 0,
and its new flit 0 is lost. The specification closes it by making the
hold-off cover the round trip, and the model with a one-way hold-off still
shows it. The counterexamples and their tests:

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
at acks, requests, replays, NOPs and INITs. The five unit checkers and
the cover module are bound into both ends. Every port of both ends is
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
                   table, with its counter, and ``err_req_merge`` (repeated
                   and out-of-order selective requests, a full queue)
limits             ``full_replay`` (replay buffer full), ``wrap`` (several
                   times 1,024 flits), ``sel_toggle`` (SEL_EN off and on in
                   traffic), ``expiry_in_replay``, ``timer_idle``,
                   ``timer_after_replay``, ``timer_replay_cut``,
                   ``retrain``
link start         ``init_full_line`` (old flits, an old INIT among them, in
                   both lines at reset), ``init_lost_a``, ``init_lost_b``,
                   ``init_lost_both``, ``init_seen_lost_a``,
                   ``init_seen_lost_b``, ``reset_one``, ``up_on_traffic``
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

Coverage
--------

``make coverage`` runs the link's unit and top-level tests in Verilator,
counts their data for ``rtl/link`` alone and checks the link as a block of
its own, beside the codec. In the CI run of this release the link's tests
reached every one of its 162 lines and 301 branch arms. Three functions
that run only at elaboration are excluded (``acf_link_clog2`` and the CRC's
``times_x`` and ``crc_mask``). The formal-size unit and top-level tests
have models of their own, because they reach arms that exist only at that
size.

The test plan's cover points are cover properties in
``dv/link/checkers/acf_link_cover.sv``, bound into every ``acf_link`` of the
top-level tests, and the units' checkers add a few of their own. Every one
of the 53 was hit. The module has one point for each row of the
specification's error table that a test can make (a corrupt header that
passes the CRC cannot be made), each request kind sent, taken and dropped,
a merged selective request and a full selective queue, a full window and a
full replay buffer, an expiry during a replay, retrain, the sequence wrap at
both ends, SEL_EN turned off and on in traffic, an INIT and a seen INIT
lost, link up on an INIT and on traffic, a full line and an old INIT at
start, both restart causes, and the hold-off ending while a flit is in the
line. ``link_up_on_traffic`` was written for the one point no other test
reached, an end that comes up on traffic because every INIT with
``init_seen`` is lost.

Proofs
------

``make formal`` runs nine SymbiYosys runs of the link at its formal size
(``dv/link/formal``) beside the codec's, and CI runs them. Each run passes
only when the prover says so. Every property is also a concurrent assertion
in the units' checkers, which are bound in every unit and top-level test.

The pair harness joins two ``acf_link`` instances back to back. Each line
can poison any beat or flip exactly one bit of it, in any cycle and in both
directions, and the protocol valid at each end is free. The lines are held
ready, because free ready lines fit only very shallow bounds. The replay and
re-request timeouts and SEL_EN are free constants per end, and the harness
writes an INIT_HOLDOFF of 0 over APB first, which is safe because both lines
start empty. Each payload flit carries its own index, so order and loss are
checked without storing data. The CRC state of both ends is cut, and each
verdict becomes "no bit of this flit was flipped", which the crc run proves
for the real CRC. The unit runs leave every input of the unit free except
for the assumptions named below, each of which is an assertion on the
neighbouring unit in simulation.

====================== ========= ========= =====================================
Run                    Result    Depth     Property
====================== ========= ========= =====================================
link_crc-prove         proved    1 step    a flit from the transmit CRC path
                                           passes the receive check exactly when
                                           no bit was flipped, with at most one
                                           flipped bit per beat
link_tx_buf-prove      proved    unbounded at most TX_FLITS flits are held and
                                           the send pointer stays within them,
                                           the oldest held flit moves only to
                                           one past a peer ack inside the sent
                                           window, and no beat is written into
                                           a held flit or the flit being read
                                           (assumes the scheduler's
                                           ``a_send_step`` and
                                           ``a_sched_hold_on_held``)
link_rx_order-prove    proved    unbounded the gate never claims a valid or
                                           claimed slot and rows land only in
                                           the writer's claimed slot,
                                           ``H - D <= RX_FLITS``, a selective
                                           request names a hole or H, and a
                                           go-back-N request the first missing
                                           number (assumes the check unit's
                                           claim and result order)
link_pair-order        passed    46        each end delivers the other's flits
                                           in offer order, each exactly once,
                                           bit-exact, never one not offered,
                                           every flit released and not yet
                                           delivered is valid in the peer's
                                           window, and a reset of both ends
                                           raises neither restart cause
link_pair-progress     passed    52        with faults only before cycle 24
                                           and both timeouts at 8, no flit
                                           waits 32 cycles or more after the
                                           later of its offer, clean lines and
                                           both ends up
link_pair-reach        covered   46        link up at 17, delivery after a bad
                                           flit and after a replay at 29, a
                                           full window at 36
link_pair-wait         covered   52        a wait of 28 cycles is reachable
link_tx_buf-cover,     covered   24        the unit runs' own reach points
link_rx_order-cover
====================== ========= ========= =====================================

The unit proofs were shown not to be vacuous on copies of the RTL with one
fault each (the ack window widened by one, the gate without its claim
test), and each failed. The pair runs are bounded and reach no sequence
number wrap. At the formal size four held flits and a round trip of about
20 cycles deliver about one flit every four cycles, so two wraps (32 flits)
need about 200 steps, while the order run's cost grows about 1.4 times a
step and reaches 46 steps in about 2.5 minutes. An unbounded attempt on the
pair (PDR) did not converge in 5 minutes. The wrap is covered by the unit
proofs, which hold at every depth, and in simulation by ``link_wrap`` and
the formal-size random tests. The progress bound of 32 cycles is close to
the 52-step depth, so it shows that delivery resumes in the first cycles
after the lines clear, not the specification's bound of two round trips
plus ``REQ_TIMEOUT``, which ``link_burst_resume`` measures.
In CI the nine runs took 7.5 minutes of wall time beside the codec's five,
most of it the progress run.

Mutants
-------

Thirty rows of ``dv/mutants/mutants.tsv`` (m34 to m63) were drawn from the
link's RTL with ``draw.py --under rtl/link``, half in control logic, and run
against each unit's own test. 27 are killed and 3 are proved equivalent. m48
and m62 change only the width of a zero extension and are proved from reset
by the equivalence checker. m43 changes the reset value of the scheduler's
token type register, which is written in every issue cycle before its valid
bit rises. It reaches only ``line_tx_data`` in the third cycle after reset,
while ``line_tx_valid`` is low, so a SymbiYosys harness proves every output
of the scheduler equal from reset with ``line_tx_data`` compared only while
``line_tx_valid`` is high (``dv/mutants/README.rst``). When the order unit
grew, m46's line moved past its drawn number and has a twin, so the runner
takes the nearest of several equal lines.

Gate level
----------

The synthesized netlist of the whole default-size block runs ``link_random``
with two instances back to back and errors on both lines, and a reset test
started from X checks every control output of both ends through resets of
both and of one end (``make gate-link``, outside CI; the synthesis page
gives the figures). The same reset test runs on the RTL as
``link_reset_x``.

Not run
-------

* The pair proofs are bounded at 46 and 52 steps and reach no sequence
  number wrap, and the pair was not proved with free line ready (see
  Proofs).
* The codec loopback runs in the simulator only, so it adds nothing to the
  coverage figures. The link's own tests reach every line and arm it does.
