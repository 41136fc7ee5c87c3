Link layer design review
========================

The plan of the link layer was reviewed before design work by a reviewer who
had only the requirements and the plan, and the specification written from
it was reviewed again, before the receive-order and scheduler RTL, by a
second reviewer who had no part in either. Both worked their cases by hand.
The protocol models then checked the replay rules (see the verification
page), and their two findings are the third table. A review of the RTL and its
tests found two more faults in the plan, which are the last table.
Each row below is a fault shown with a concrete case, the fix taken, and the
test or run that covers it. Test names are those of the regression list
(``make test-NAME``).

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 26 20

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - L1
     - serious
     - Flit 40 arrives bad with no hole open, so the receiver asks for H = 40.
       Flit 41 arrives good, 40 becomes a hole and is asked for again, and
       the peer replays 40 in two consecutive slots. The first copy's valid
       bit is written a few cycles after its last beat, so the second copy's
       beat 0 still finds the slot free and writes over it. If the second
       copy is bad, a bad flit is delivered as good.
     - The write gate is decided at beat 0 and claims the slot. A bad
       decision releases the claim. The request for H after a bad flit marks
       H as requested.
     - ``link_review_l1`` (second copy bad), ``link_review_l1_first`` (first copy bad), ``link_murphi_cut_claim``, and the claim assertions of the order unit's checker in every test
   * - L2
     - serious
     - D = 100 is a hole and 101 to 163 are stored. After the replay of 100,
       D rises by one every 4 cycles. Flit 175 is outside the window at its
       beat 0 and inside at its last beat, and was marked valid over the old
       payload of 111.
     - The gate result travels with the flit, and only a written flit can
       become valid.
     - ``link_review_l2``, ``link_murphi_unwritten_good``, and the order unit's checker (only a written flit becomes valid)
   * - L3
     - serious
     - B has nothing to send and its only NOP, carrying ack 9, is lost. With
       NOPs sent only on news, A replays until retrain.
     - Every idle slot carries a NOP with the current ack.
     - ``link_review_l3``, and the codec loopback's odd stops (``link_loopback``)
   * - L4
     - serious
     - A sends 200 to 270 and goes idle. 200 and its first replay are bad, B
       stores 201 to 263 and discards 264 to 270. A NOP with seq 271 made 264
       to 270 holes with H 71 past D, and the range rule allowed SEQ_W = 3 at
       the formal size.
     - H is clamped to D + RX_FLITS, a NOP past the window is handled as a
       flit past it, H - D <= RX_FLITS is asserted, the range rule is
       RX_FLITS + 2 * TX_FLITS + 1 <= 2^SEQ_W, and the formal size has
       SEQ_W = 4.
     - ``link_review_l4``, and the assertion ``H - D <= RX_FLITS`` in every test
   * - L5
     - serious
     - Both ends reset while about 25 old flits with sequence numbers 0 to 5
       are still in the line. B delivers old data as 0 to 5 and discards A's
       new 0 to 5 as duplicates.
     - INIT handshake after reset (and the hold-off of row R1).
     - ``link_init_full_line``, ``link_house_reset_both``, ``link_init_lost_a``, ``link_init_lost_b``, ``link_init_lost_both``, ``link_init_seen_lost_a``, ``link_init_seen_lost_b``
   * - L6
     - serious
     - A formal harness that may XOR any pattern into a flit can add a
       multiple of the CRC polynomial, so no-loss can never be proved.
     - The harness chooses per flit between poison and a single-bit flip.
     - ``formal-link_crc-prove`` (one flipped bit per beat is always
       caught), ``formal-link_pair-order`` and ``formal-link_pair-progress``,
       whose lines poison a beat or flip one bit, never a free pattern
   * - L7
     - minor
     - Every flit past the window sent its own go-back-N request, and each
       restarted the replay, about 50 times before it got past the hole.
     - Go-back-N once per re-request timeout, and a go-back-N request for the
       start of the running replay is ignored.
     - ``link_err_past_window`` (go-back-N requests and replays counted against the timeouts)
   * - L8
     - minor
     - With delivery at the line rate, the backlog behind a hole drains only
       in idle slots, so at a flit error rate of 1e-2 it grows until the
       window overflows.
     - The protocol receive port carries two beats per cycle.
     - ``link_goodput_1e3`` and ``link_goodput_1e2`` (peak window reported)

Specification review
--------------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 26 20

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - serious
     - Both ends come up and B sends payload 0 to 23, then both ends reset
       again while B's last INITs (with ``init_seen`` set) and the old 0 to
       23 are still in the line. A takes the old INIT as its first and
       delivers the old 0 to 23. If instead B comes up on an old INIT and its
       new INITs are lost, A never comes up and nothing raises retrain.
     - The receive half ignores every flit for ``INIT_HOLDOFF`` cycles after
       reset (register, reset 1024, at least the line's one-way delay).
     - ``link_init_full_line`` (an old INIT among the old flits), ``link_murphi_old_init``, and the model's hold-off check in every top-level test
   * - R2
     - serious
     - A NOP fills every idle slot, so a flit whose last protocol beat comes
       just after a NOP has started waits up to ``FLIT_BEATS`` cycles more,
       and one that comes after the next slot's choice waits a whole slot.
       The 4-cycle target cannot be met in the worst case.
     - None in the design: the NOP in every slot is what repairs a lost ack
       (L3). The target stands, and the measured best and worst figures are
       reported, with the miss in the known issues.
     - ``link_latency``, a listed known failure (5 to 12 cycles)
   * - R3
     - minor
     - One end is reset alone while the other has nothing outstanding. Its
       replay timer never runs, so ``retrain_req`` is never raised.
     - The specification first said that such an end only counts the INITs
       in RX_IGNORED. The code review found the hang behind that (L9), and
       the end now raises retrain at once.
     - ``link_reset_one`` (retrain with flits outstanding), ``link_house_reset_one`` and the tests of L9
   * - R4
     - minor
     - Whether each bad flit makes the request for H due again, and when the
       requested mark of H clears, was open. One reading replays one flit
       three times after three bad flits, the other delays a real hole by
       ``REQ_TIMEOUT``.
     - One request per value of H. The mark clears when H moves and at the
       re-request expiry.
     - The request check of every header in every top-level test, against a model that asks for H once per value, for example in ``link_err_crc`` (three bad flits in a row)
   * - R5
     - minor
     - A go-back-N request does not mark the holes it covers, so each is also
       requested selectively, and the peer serves those first, about 63
       duplicate slots in a burst.
     - A go-back-N request marks every open hole requested.
     - ``link_err_past_window``, ``link_goodput_1e2``, and the request check of every header in every top-level test
   * - R6
     - minor
     - The re-request timer is shared, so a hole opened just before an expiry
       is asked for again early.
     - None: one timer per slot costs ``RX_FLITS`` counters. The
       specification states the duplicate it causes.
     - The duplicates it causes are counted in RX_DUPS, which every top-level test checks against the model
   * - R7
     - minor
     - When a peer ack takes effect, when the replay timer expires and when
       ``line_tx_valid`` first rises were not tied to port cycles, so tests
       could not check them.
     - The specification gives bounds from port cycles for each.
     - ``link_err_expiry``, ``link_timer_idle``, ``link_timer_after_replay`` (every expiry and ack checked within the stated bounds)
   * - R8
     - minor
     - The unit plan allowed 4 cycles from a port cycle to a counter event,
       which the acks and requests of a peer header cannot meet.
     - 0 to 5 cycles. The counter read rule of 8 cycles still holds.
     - The counter reads of every top-level test, under the 8-cycle rule

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 26 20

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - M1
     - serious
     - Both ends reset while an INIT with ``init_seen`` set from the previous
       start is still in the A to B line. B comes up on it and sends
       traffic, A ignores it while it waits for an INIT, and the link hangs
       until retrain.
     - The same as R1: the receive hold-off after reset.
     - ``link_murphi_old_init``, ``link_init_full_line``
   * - M2
     - serious
     - A is up and B, which has A's INIT, is not, when A alone is reset with
       its flit 0 in the line. Every INIT A sends without ``init_seen`` is
       lost. B comes up on the old flit 0, A comes up on one of B's last
       INITs with ``init_seen`` set, and A's new flit 0 is discarded at B as
       a duplicate and lost with no retrain.
     - The hold-off must cover the round trip plus the reset skew, so A
       drops B's last INITs and raises NO_INIT on B's first NOP.
     - ``link_murphi_lone_start``, ``link_murphi_lone_start_init`` and each
       at the formal size, and the message model's lone-reset runs with the
       round-trip hold-off

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 26 20

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - L9
     - serious
     - B is reset alone while A has nothing outstanding. B sends INITs with
       ``init_seen`` clear, which A, being up, ignores. A sends NOPs, which B
       ignores while it waits for an INIT. Neither end comes up, A's replay
       timer never runs, and neither raises retrain, so the link hangs.
     - An end that is up and gets a good INIT with ``init_seen`` clear, or an
       end past its hold-off that has not seen an INIT and gets a good
       payload flit or NOP, raises retrain at once, with its own cause bit
       (PEER_RESTART, NO_INIT) and counter. The hold-off must cover the
       one-way delay plus the skew between the two resets.
     - ``link_restart_a_traffic``, ``link_restart_b_traffic``, ``link_restart_a_idle``, ``link_restart_b_idle``, ``link_restart_a_full``, ``link_restart_b_full``, ``link_restart_skewed`` and each at the formal size (``_formal``), ``link_house_reset_one``, the order and register unit tests, and the message model's runs msg-lone-sel, msg-lone-gbn and msg-lone-detect (``make model``)
   * - L10
     - minor
     - With a NOP in every idle slot there is never an idle line, so the
       4-cycle transmit latency target had no point of measurement. A flit
       that completes while a NOP is under way waits up to
       ``FLIT_BEATS - 1`` cycles more.
     - The target is measured at the best phase against the NOP slots, a
       slot boundary with nothing under way, and the wait behind a NOP is
       reported beside it.
     - ``link_latency`` (every phase measured at both ends)
