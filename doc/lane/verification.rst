Lane block verification
=======================

The lane block is checked at two levels. Each unit has a testbench of its
own with an independent model of what the unit must do, written by the
unit's designer. The block as a whole runs in a testbench of two instances
back to back, whose reference model and tests were written from the
specification alone, by people who did not read the RTL. Every test is a
line of the regression list and runs with ``make test-NAME``. Bound checkers
with concurrent assertions watch every unit in every test that holds it.
In every top-level test ``acf_lane_edge_chk`` also records each rising edge
of both clocks and fails any change, outside a reset of ``rst_n``, of a
``clk``-side output, of the register side's answer, done, fail, cause event,
reset status and configuration idle, or of the FIFO storage's write port,
that falls at a time with no edge of its clock. The register unit's checker
makes the same check in its unit tests. Against the design before the
receive reset controller, whose receive reset cleared ``clk``-side flops
between edges, the check failed in ``lane_reset_phase`` with 155 such
changes.

Reference model and testbench
-----------------------------

``tb_lane`` connects two instances, A and B. Each one's ``phy_tx_data``
goes through a channel model into the other's ``phy_rx_data``. Each end has
its own ``clk`` from a timed process with its own period and phase, and an
end's ``phy_rx_clk`` is the far end's ``clk`` behind a channel phase,
because the PHY forwards the far transmit clock. A frequency offset is a
period that differs by the offset.

The channel works on bits. It builds each physical lane's bit stream from
the far end's words, delays it by the lane's skew in UI behind a common
word phase, and cuts it into words again. Each receive lane can take any
transmit lane, which covers reversal, random orders and one lane copied
onto two. It flips bits at a rate or at chosen positions, holds a lane at 0
or 1 or fills it with noise, slips a lane by bits or words, overwrites
chosen words and raises ``phy_rx_err`` on chosen words. It records what it
changed.

The reference model (``dv/lane/model``) follows each end's transmit half
from the beats it accepted and its register writes, and predicts the line
format on ``phy_tx_data`` word for word. On the receive side it predicts
the stream the far end delivers: every DATA and DATA_SOC beat once and in
order, beats missing only across a break, delivery resuming at a DATA_SOC.
For each delivered beat it gives the symbols, the erasure bits that must be
set (no source, PHY flag, ERASE) and those that may be set (a lane between
its fault and its detection bound, or between its recovery and its relock
bound), and the symbols the channel changed. The scoreboard compares
``rx_out`` with it in order. The model also runs alone, without the design,
as a self-test (``lane_model``, ``lane_model_full``).

Where the specification leaves a bound open, the model takes a margin and
says so in its source: a lane's lock bound of 4 periods plus 64 cycles,
beats up to 48 cycles before a reset or restart that may be lost, and
threshold writes in force 20 cycles after the write.

Unit tests
----------

========================= ==================================================================
Tests                     What they check
========================= ==================================================================
``lane_tx``,              every word of ``phy_tx_data`` against an independent model of the
``lane_tx_2``,            line format, over random traffic, mode and repair changes (two
``lane_tx_full_period``   before one marker, a change taken back in the sample cycle) and
                          resets in traffic; throughput of AM_PERIOD - 4 beats a period and
                          the latency of 2 cycles; nothing pending right after reset
``lane_regs``,            APB with wait states and random PSTRB against a behavioral receive
``lane_regs_2``,          half in a second clock: configuration records, tagged reads with
``lane_regs_full_period`` random answer delays, a stopped answer, the time-out, the late
                          answer and reads of other lanes, a reset of the receive half in the
                          middle of a read and a read in the first cycle after it, causes
                          with merged events, irq
``lane_align_s1`` to      one lane against an independent stream generator: lock at every
``lane_align_long``       bit offset, the sync word in the data without a valid label, a
                          false sighting before a true one, lock time after a restart at a
                          random phase, marker pulses and the delay line contract, loss after
                          LOSS_MARKERS bad markers and at once on another label,
                          SYNC_TOLERANCE, the PRBS count against the injected errors, PHY
                          flags on single words at every bit offset
``lane_deskew`` to        T from the framing lane only, a slipped lane named as failed
``lane_deskew_default``   locking first at six restart phases, every restart cause, relock
                          placed against the same T, two lanes with the framing label
``lane_remap`` to         framing decode at 0 to 3 bit errors, every framing rule, the stop
``lane_remap_3``          and its end at gaps of 1 to 9 beats, framing noise, breaks from
                          restart, lost source, overflow and reset, conflicts, the erasure
                          mask, a full FIFO
``lane_fifo_*``           two clocks at equal frequencies with random phase and at +1,000
                          and -1,000 ppm over 10^6 beats at the default period (never full,
                          by assertion), an overflow at +100,000 ppm, resets of each kind in
                          traffic through the real reset controller, at random points of the
                          ``clk`` period, with the entry and exit edges of each side checked
``lane_rx_reset*``        the receive reset controller against a model of the Resets
                          section: pulses of 1 to 60 cycles, requests while the last reset
                          is still leaving, +-1,000 ppm, ``phy_rx_clk`` at 0.23 and 3.7
                          times the ``clk`` period and stopped, each side's reset moving
                          only at its own clock's edges, and the checker's covers hit
``lane_rx_stat*``         configuration, tagged answers, counters and cause senders
========================= ==================================================================

Top-level tests
---------------

================================ ==============================================================
Test                             What it checks
================================ ==============================================================
``lane_bringup``,                random skew up to 39 UI, reversed wiring one way and a random
``lane_bringup_2``               order the other, PRBS error counters in training (zero, then
                                 exact against injected errors), then 100,000 beats each way
                                 with gaps and codeword starts, every beat once, in order and
                                 exact
``lane_skew_max``                skew of exactly 39 UI, and one lane beyond the range (erased,
                                 CAUSE.SKEW set, the others exact)
``lane_repair``                  one and two failed lanes named (a data lane and the framing
                                 lane among them), retrain, exact traffic; three dead lanes,
                                 the third erased in every beat
``lane_throughput``,             the targets, below
``lane_tx_latency``,
``lane_latency``,
``lane_align_time``
``lane_top_regs``                every register's reset value and access, PSTRB, RW1C,
                                 unmapped addresses, both ends
``lane_counters``                BEATS, ERASED, UNDECODABLE, NO_FRAMING and the per-lane
                                 counters against the channel's events, the 48-bit capture
                                 rule, CLEAR
``lane_causes``                  each sticky cause by its case, RW1C, IRQ_EN and irq
``lane_first_cycle``             an APB access and a transmit beat in the first cycle after
                                 each reset ends, ports quiet while the logic behind them is
                                 in reset
``lane_erase``                   ERASE written in traffic, in force within 40 cycles and
                                 exactly from then on
``lane_mode_change``,            mode and map taken at a marker with TX_PENDING until then,
``lane_repair_change``           two writes before one marker, the illegal repair writes
``lane_fault_dead``,             a data lane stuck at 0, at 1 or in noise, and with the PHY
``lane_fault_recover``           flagging it: erased within LOSS_MARKERS + 1 periods, at once
                                 for flagged words; its recovery without touching the other
                                 lanes
``lane_fault_slip``,             slips by one UI and one word, two lanes with one label, a
``lane_fault_conflict``,         slipped failed lane locking before the framing lane, the sync
``lane_fault_slipped_first``,    word in the data without a valid label, restarts at random
``lane_fault_restart_phase``     phases
``lane_fault_flags``             PHY flags on single words at every bit offset
``lane_fault_framing_noise``     the framing lane turned to noise: the stop, the residual, the
                                 resume at a DATA_SOC
``lane_fault_undecodable``       undecodable symbols on DATA, DATA_SOC and IDLE beats, and the
                                 framing lane lost and regained in mid-word
``lane_clock_ppm_fast``,         10^6 beats at +1,000 and -1,000 ppm at the default period,
``lane_clock_ppm_slow``          no beat lost, OVERFLOWS zero
``lane_clock_overflow``          10% offset: beats dropped, counted, CAUSE.OVERFLOW, resume
                                 at a DATA_SOC
``lane_clock_phy_reset``         a reset of the receive half alone in traffic and in mid-word,
                                 the configuration sent again, a lane unlocked by one bad
                                 marker
``lane_clock_block_reset``,      ``rst_n`` of one end alone, and a far end that restarts its
``lane_clock_far_restart``       markers
``lane_clock_stopped_read``      the PHY clock stopped after a read's request, the time-out,
                                 blocked reads and the late answer; a receive reset while the
                                 PHY clock is stopped, held until the clock runs
``lane_reset_phase``,            40 receive resets a run at random points of the ``clk``
``lane_reset_phase_2``           period, with reads in flight, causes crossing and second
                                 pulses while the first is still leaving: the scoreboard,
                                 delivery from a DATA_SOC, the read outcomes, no cause without
                                 an event, realignment within four periods
``lane_system``                  the codec's encoder, the lane block with three dead lanes
                                 (two repaired, one erased) and random bit errors, the codec's
                                 decoder, at RS(544,514)
``lane_system_breaks``           RS(64,62) behind the block across 48 breaks in mid-word
                                 (receive resets, framing lane lost and in noise, FIFO
                                 overflows): every word marked good equals a word sent, in
                                 order and once
================================ ==============================================================

Measured results
----------------

========================================= ============================ ===============================
Figure                                    Result                       Measured by
========================================= ============================ ===============================
Transmit throughput, default period       2,044 beats a period         ``test-lane_throughput``
Transmit latency                          2 cycles on every beat       ``test-lane_tx_latency``
Receive latency, equal clocks             10.06 and 9.72 cycles,       ``test-lane_latency``
                                          constant
Receive latency, +1,000 and -1,000 ppm    10.99 to 14.03 and 10.01 to  ``test-lane_clock_ppm_fast``,
                                          11.01 cycles                 ``test-lane_clock_ppm_slow``
Alignment after reset or restart,         6,163 cycles worst of 8,192  ``test-lane_align_time``
default period
Dead lane erased                          1.02 to 1.86 periods (bound  ``test-lane_fault_dead``
                                          3)
Lane relocked after recovery              1.0 to 1.4 periods (bound 4) ``test-lane_fault_recover``
Restart at a random phase, small period   2.4 to 3.2 periods (bound 4) ``test-lane_fault_restart_phase``
Framing lane in noise, stop               3 to 4 beats after the       ``test-lane_fault_framing_noise``
                                          failure
FIFO peak occupancy over 10^6 beats       7 of 16 at +1,000 ppm, 4 at  ``test-lane_fifo_fast``,
                                          -1,000 ppm                   ``test-lane_fifo_slow``
Codec behind the block, three dead lanes  2,000 of 2,000 words         ``test-lane_system``
                                          corrected, none flagged
2-beat code across 48 breaks              11,527 words marked good,    ``test-lane_system_breaks``
                                          all equal; 256 flagged or
                                          cut
========================================= ============================ ===============================

Mutants
-------

The block's rows are m64 to m95 of the project's mutant table, drawn from
its units, half in control logic, and committed before any run. m69 left
the table when its line in the FIFO changed with the receive reset (its
test had killed it), and m94 and m95 were drawn in its place. Each runs against its unit's test (``make
mutants``). 24 are killed and 7 are proved equivalent, none is waived and
none is left out of the run.

Five rows are proved by the equivalence checker from reset (m79, m88, m92,
m95, and m77 with the FIFO write data counted only while it is written), and
two by SymbiYosys harnesses where the checker ran out of its budget. The
harness of m66 (the deskew's marker time) proves every output equal from
reset with every input free. The harness of m90 (the reset value of the held
configuration record) holds the register unit, the statistics unit and the
receive reset controller with both clocks free. It showed that the PHY side
can take the held record in the last PHY cycle before its reset, after the
clk side's reset has cleared the record, so it leaves that cycle out of the
comparison of the statistics unit's configuration outputs. Their readers take
them only at the next PHY edge, which resets them, and the two without a reset
(``rmp_erase_s2`` and ``aln_diff_q``) are loaded again during the reset.
``dv/mutants/README.rst`` describes each proof.

What was not run
----------------

* Line and branch coverage of the lane block. Its tests run in the
  simulator in CI, and it joins the coverage report at the block's closure.
* Formal proofs of the FIFO, the read handshake, the deskew invariant and
  the remap. Their properties run as assertions of the bound checkers in
  every test.
* Gate-level simulation and layout.
* The unit and top-level tests ran in Verilator during their writing, but
  CI runs them in the simulator only. The receive reset controller's unit
  test, ``lane_reset_phase``, the clock-edge checkers and the FIFO checker's
  new properties have run in the simulator only.
