Lane block design review
========================

The plan of the lane block was reviewed before design work in one pass by a
reviewer who had only the requirements and the plan, and who worked its
cases by hand. The plan already carried each fix when the specification was
written. The first table keeps those findings, D1 to D8. The second holds the
faults that the first top-level tests found in the specification and the
RTL, with their fixes. The third holds a fault in the receive half's reset
found by reading the RTL against the specification, and what a second
independent review of its fix found. Test names are those of the regression list (``make
test-NAME``).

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
   * - D1
     - serious
     - With the far clock 1,000 ppm fast and an 8-entry FIFO, the pointer
       round trip through both synchronizers holds about 6 entries and the
       writer gains 2.04 beats on the reader within one period, so near the
       end of most periods a beat is dropped. Removing the markers keeps the
       average rate, not the depth.
     - 16 entries, storage chosen by area (register-file macros, 1,651 um2
       against 3,077 um2 of flops).
     - ``lane_fifo_fast``, ``lane_fifo_fast_full``, ``lane_fifo_slow``,
       ``lane_fifo_slow_full`` (10^6 beats at +1,000 and -1,000 ppm at the
       default period, never full by assertion, peak occupancy 7 and 4 of
       16), ``lane_clock_ppm_fast``, ``lane_clock_ppm_slow`` (10^6 beats
       through two instances, OVERFLOWS zero).
   * - D2
     - serious
     - A failed lane named in the repair set still sends markers, slipped one
       word early. After a restart it locks first and sets T, so lanes 4
       words later get a delay of 2,047 and stay erased, while the failed
       lane counts as aligned. A chance copy of the sync word in a lane's
       PRBS recurs one period later and looks like a lock.
     - A sighting needs a valid label after the sync word, a lock needs two
       sightings one period apart with the same label, only the framing
       lane sets T, and the sync word is checked against every label's PRBS
       at design time.
     - ``check_line_code.py`` (sync word in no label's PRBS), the alignment
       unit tests ``lane_align_s1`` to ``lane_align_long`` (sync word in the
       data without a valid label never locks, a false sighting delays a
       lock by one period at most), the deskew unit test (a slipped lane
       locking first at several phases), ``lane_align_time``,
       ``lane_fault_slipped_first``, ``lane_fault_restart_phase``.
   * - D3
     - serious
     - The receive half is reset alone while beats 0 to 5 of a word have
       reached the codec, and delivery resumes at beat 9 of a later word,
       which the codec joins to the open word. An undecodable framing
       symbol on a DATA_SOC beat became an erased beat without SOC, and the
       codec dropped the whole word without status.
     - After any break nothing is delivered until the next DATA_SOC. An
       undecodable symbol gives an all-erased beat with SOC set. The block
       relies on the codec's rules for a cut word and a stray beat.
     - The scoreboard's resume rule in every top-level test,
       ``lane_first_cycle``, ``lane_clock_phy_reset``,
       ``lane_fault_undecodable``, the remap unit test, ``lane_system``
       (the codec behind the block at RS(544,514)), ``lane_system_breaks``
       (RS(64,62) behind the block across resets of the receive half,
       framing lane losses and noise and FIFO overflows in mid-word: no
       word marked good differs from the one sent).
   * - D4
     - serious
     - A framing lane that fails into noise is decoded until the marker
       checks unlock it, so hundreds of beats are invented or dropped
       without erasure, and a 2-beat code passes about one wrong word per
       failure.
     - A second undecodable symbol within 8 beats stops delivery at once,
       until the framing lane passes its next marker check, then delivery
       resumes at a DATA_SOC. The residual is stated in the specification.
     - ``lane_fault_framing_noise`` (the stop 3 to 4 beats after the
       failure), ``lane_counters``, the remap unit test.
   * - D5
     - serious
     - The PHY clock stops just after a read's request, the read ends with
       an error, the clock restarts, and the late answer completes the next
       read with the old lane's value. A reset of the receive half alone
       left the same hazard.
     - Each request carries a tag (select and sequence bit) that the
       answer returns. After a time-out, reads of the receive half end with
       an error until the late answer arrives or the receive half is reset.
       The handshake state is held in reset with the receive half.
     - ``lane_regs``, ``lane_regs_2``, ``lane_regs_full_period`` (a stopped
       answer, the time-out, the late answer and reads of other lanes, a
       reset in the middle of a read and a read in the first cycle after
       it), ``lane_first_cycle``, ``lane_clock_stopped_read``. The proof of
       the handshake was not run.
   * - D6
     - minor
     - With a frequency offset the FIFO's occupancy moves with the drift,
       so the latency cannot be constant.
     - The latency target and its constancy hold at equal frequencies, with
       up to about 3 cycles more under an offset.
     - ``lane_latency``
   * - D7
     - minor
     - Adopting a label only after lock took about 4 periods after a
       restart just after a marker, past the alignment target.
     - The label is adopted at lock.
     - ``lane_align_time``, the alignment unit tests
   * - D8
     - minor
     - With a non-zero bit offset a lane word takes bits from two PHY words,
       and a flag on only one of them was missed.
     - The word's flag is the OR of both words' flags.
     - The alignment unit tests and ``lane_fault_flags`` (a flag on single
       words at every bit offset)

Found by the first tests
------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 26 20

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - minor
     - In training on a clean line, every lane with a delay of 5 or more
       read 9 to 22 PRBS bit errors after alignment. The lane's output
       register follows a new delay one cycle after placement, and the last
       words taken at the old delay were compared and counted once the lane
       was placed.
     - A word is compared only when its lane was placed before and while it
       left the delay line.
     - ``lane_bringup``, ``lane_bringup_2``
   * - T2
     - serious
     - CTRL.TX_ACTIVE = 0 and a REPAIR that moves the framing label were
       written before one marker. The receiver's lanes unlock on the new
       labels at that marker's check, while the last data beat before it is
       still in the delay lines, so it is never delivered.
     - A REPAIR write is taken only while TRAIN is requested and in force,
       so a marker that changes the labels always follows TRAIN beats.
     - ``lane_repair_change``, ``lane_regs``
   * - T3
     - minor
     - Two undecodable symbols 5 beats apart stop delivery. The framing
       lane's next marker check is good, and delivery resumed at once, so a
       DATA_SOC sent just before that marker, still in the delay lines when
       the check was made, was delivered with the beats after it.
     - The stop ends when the marker whose check was good passes the
       remap's write stage, so the rule holds in beat order.
     - ``lane_counters``, ``lane_remap``, ``lane_remap_2``, ``lane_remap_3``
   * - T4
     - serious
     - A lane unlocks at the marker check, which is made as the marker
       leaves the lane's bit shifter, while the words sent just before that
       marker are still in its delay line. The lane was erased, or for the
       framing lane delivery stopped, from that moment, so the last beats
       before the marker lost the lane: two data beats were never delivered
       when the framing lane lost lock, and a data lane unlocked by one bad
       marker was erased in the two beats before it.
     - The deskew keeps a lost lane placed for its delay less
       ALN_MARK_LAG - 1 cycles, until its marker reaches the delay line
       outputs. The specification states the rule.
     - ``lane_fault_undecodable``, ``lane_clock_phy_reset``, the deskew unit
       tests and the deskew checker (a lost lane is held at most one delay
       line's length)

Receive reset
-------------

The fix of R1 changed the architecture, so it was reviewed in the same way
as the plan, by a reviewer who had the requirements, the plan and the
changed documents. The reviewer worked each case in scratch simulations
whose synchronizer model takes an input that changes near the clock edge
as old or new at random, and found R2 to R5. In the same runs about 4,200
pulses of every length and phase, with clocks equal and 1,000 ppm apart,
stopped clocks, ``rst_n`` alone, reads, configuration records and cause
toggles in flight, and the FIFO nearly full and nearly empty, kept every
handshake in step and delivered only completely written beats.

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
     - A lone ``phy_rx_rst_n`` fell 20 ps before a ``clk`` edge while beats
       were delivered and a PHY read was waiting. ``rst_n & phy_rx_rst_n``
       went unsynchronized to the clear pins of the ``clk``-side reset
       synchronizer and of the FIFO's read side, so ``rx_out_valid``,
       ``rx_aligned``, the read handshake and the cause receivers cleared
       between edges while the codec's input, the APB answer registers and
       the sticky causes sampled them. The codec could load part of a
       pending code (n = 64 with t = 15, which is illegal), a read could end
       with ``pready`` and stale data, and a cause could set with no event.
     - ``acf_lane_rx_reset`` makes the receive half's resets. ``rx_rst_n``
       is a ``clk`` flop that follows ``phy_rx_rst_n`` through a
       synchronizer, ``phy_rst_n`` is ``rx_rst_n`` through a synchronizer in
       ``phy_rx_clk``, and each move waits for the PHY side to follow the
       last. The FIFO takes each side's reset as given.
     - ``lane_reset_phase``, ``lane_reset_phase_2`` with the clock-edge
       checker in every top-level test (155 changes off the edge against
       the old design, none now), the register unit's edge assertions in
       ``lane_regs``, ``lane_rx_reset`` and its variants, ``lane_fifo_*``
   * - R2
     - minor
     - ``phy_rx_clk`` stops just after the ``clk`` side has released the
       receive half, and ``phy_rx_rst_n`` falls again. The request waits
       for the PHY side to follow the release, which needs its clock, so
       STATUS.RX_RESET stays low and a PHY read ends by the time-out, not
       with ``pslverr`` after one wait state. If the clock stops after the
       PHY side has entered reset, the ``clk`` side leaves reset and reads
       time out as well.
     - None in the RTL, because the handshake must not move without the
       PHY side. The Resets section states both cases.
     - ``lane_rx_reset_stop`` and ``lane_rx_reset_slow_stop`` stop the
       clock at random points, some with a request while leaving, and check
       that the handshake holds. No project test checks STATUS or a read in
       this exact case, which only the review's scratch run reached.
   * - R3
     - minor
     - ``phy_rx_rst_n`` falls just before a ``clk`` edge and its
       synchronizer resolves late, so the ``clk`` side enters reset at the
       fourth edge. A beat written by the PHY side between the fall and that
       first edge reaches ``rx_out`` one cycle before the reset, where the
       text said every beat delivered was written before the fall.
     - None in the RTL, because a synchronizer cannot avoid it. The Resets
       section allows beats written up to about one ``clk`` cycle after the
       fall. They are complete beats of the traffic.
     - ``lane_reset_phase`` (scoreboard), ``lane_fifo_*`` (the FIFO checker
       takes only entries written while both sides were up)
   * - R4
     - minor
     - A cause event taken by the PHY side at the edge where ``phy_rx_rst_n``
       falls toggles its request, which reaches the ``clk`` side's
       synchronizer as the ``clk`` side enters reset and clears it, so the
       cause is lost. Events two or more cycles earlier were kept.
     - None in the RTL, because one toggle bit per cause cannot tell a
       real toggle from its return to zero at the PHY side's reset. The
       Resets section says that events from about one cycle before the
       fall until the receive half is out of reset may set no cause.
     - ``lane_reset_phase`` (no cause without an event, causes set before
       the reset kept), ``lane_regs``
   * - R5
     - minor
     - At equal clock frequencies with the write pointer's change 60 ps
       before the ``clk`` edge, the synchronizer resolves early or late from
       beat to beat, and the write-to-``rx_out`` latency was 3 cycles for
       some beats and 4 for others. The target asks for a constant latency
       while aligned. This predates the reset change.
     - None. Any synchronizer shows this at a phase inside its window, and
       the target is the plan's. Listed as a known issue.
     - Not covered: the simulator has no metastability, and
       ``lane_latency`` measures a constant latency.

