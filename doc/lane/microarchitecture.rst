Lane block microarchitecture
============================

The lane block has eight units. The transmit half (``acf_lane_tx``) and the
registers (``acf_lane_regs``) run in ``clk``, and the receive reset
controller (``acf_lane_rx_reset``) makes the receive half's reset in each
clock. The receive half runs in
``phy_rx_clk`` up to the clock-crossing FIFO: one ``acf_lane_align`` per
physical lane, then ``acf_lane_deskew``, ``acf_lane_remap`` and
``acf_lane_rx_stat``. ``acf_lane_cdc_fifo`` has a side in each clock. The top
level ``acf_lane`` only connects them. Every unit takes the same parameter
list and includes ``acf_lane_defs.vh``, which holds the derived sizes, the
line code, the record layouts and the pipeline constants that two units must
agree on.

::

                clk                            |  phy_rx_clk
   tx_in -->  acf_lane_tx  --> phy_tx_data     |
                  ^ mode, repair               |
   APB  <-->  acf_lane_regs <---- handshakes ----> acf_lane_rx_stat
                  |  irq, rx_aligned           |      ^ events, state
                                               |      |
   phy_rx_data ------------------------------------> acf_lane_align x35
                                               |      | marker, label, word
                                               |   acf_lane_deskew (T, delays)
                                               |      |
                                               |   acf_lane_remap (crossbar,
                                               |      | framing, erasures)
   rx_out  <---- acf_lane_cdc_fifo (read) <---------- (write)

Transmit
--------

``acf_lane_tx`` keeps the beat counter of the marker schedule, a copy of the
mode and repair map in force, one label per physical lane and one PRBS
generator per physical lane. The map in force is recomputed from the
requested repair set when a marker starts: each physical lane gets its label
and a 2-bit source select (its label is its own index minus 0, 1 or 2), so
the data path is a 3-to-1 multiplexer per lane. Its pipeline has two stages
from ``tx_in`` to ``phy_tx_data``, which is a register.

==================== ===== =================== ========================================
Signal               Dir   Width               Meaning
==================== ===== =================== ========================================
reg_tx_active        in    1                   requested mode (CTRL.TX_ACTIVE)
reg_repair           in    REPAIR_W            requested repair set, already checked
tx_pending           out   1                   a requested mode or map is not yet in
                                               force
tx_mode              out   1                   mode in force (1 ACTIVE)
==================== ===== =================== ========================================

Receive, per lane
-----------------

``acf_lane_align`` registers its PHY word and error flag, keeps the last
three words, and in the search compares the sync word at all ten offsets.
Because a sighting also needs the label beats, each offset's match is kept
for the two cycles until they arrive. A lane's candidate (offset, label) and
its period counter give the lock, and from then the same counter predicts
each marker. The shifter takes the lane's word at the locked offset, with the
OR of the two PHY words' flags, into stage 0 of the delay line, which has
``2 * SKEW_WORDS + 1`` stages of 11 bits; the output register takes the
stage that ``delay`` names.

In the cycle of ``marker``, the lane's sync beat 0 was in stage 0
``ALN_MARK_LAG`` cycles before. ``marker`` pulses for every marker of a
locked lane, the locking one included. ``good_marker`` and ``bad_marker``
pulse with it and give the check's result, and ``loss`` pulses in the cycle
``locked`` falls.

The PRBS checker regenerates the lane's PRBS at the delay line output: it is
seeded from the adopted label when ``marker_first`` says that marker beat 0
is in the output register, and advances in every beat that is not a marker
beat. Each beat's count of differing bits is delayed by ``RMP_CHECK_LAG``
cycles and given out on ``prbs_errs`` when ``check_beat`` is high (or the
label is a spare label) and the lane is aligned, and as zero otherwise.

==================== ===== =================== ========================================
Signal               Dir   Width               Meaning
==================== ===== =================== ========================================
phy_word, phy_err    in    10, 1               the lane's PHY word and flag
restart              in    1                   unlock and restart the search (held)
sync_tol             in    TOL_W               SYNC_TOLERANCE in force
loss_markers         in    LOSS_W              LOSS_MARKERS in force
aligned              in    1                   deskew placed the lane
delay                in    DELAY_W             the lane's delay in stages
marker_first         in    1                   output registers hold marker beat 0
marker_beat          in    1                   output registers hold a marker beat
check_beat           in    1                   the beat RMP_CHECK_LAG cycles ago was
                                               TRAIN or IDLE
locked, label,       out   1, 6, 4             lock state, adopted label, bit offset
offset
marker               out   1                   the lane's marker time (pulse)
good_marker,         out   1, 1                result of that marker's check
bad_marker
loss                 out   1                   the lane unlocked (pulse)
out_word, out_err    out   10, 1               delay line output register
prbs_errs            out   PRBS_ERR_W          PRBS bit errors counted this cycle
==================== ===== =================== ========================================

Deskew
------

``acf_lane_deskew`` runs a free-running counter modulo AM_PERIOD. When a lane
with label 32 pulses ``marker`` while T is not set, T becomes the counter
value plus SKEW_WORDS and that lane's delay SKEW_WORDS. Every other locked
lane is placed at its next ``marker`` after T is set, with delay T minus the
counter value, modulo AM_PERIOD, and the range check. Thus an aligned lane's
sync beat 0 reaches its output register when the counter equals
``T - ALN_MARK_LAG + 1``, which is when ``dsk_marker_first`` is high, and
``dsk_marker_beat`` is high for that beat and the three after it.

It holds ``dsk_restart`` high for one cycle on each restart cause and while
``rxs_cfg_valid`` is low, clears T and every placement then, and counts
cycles without an aligned framing lane for the 4-period rule.

A lane loses lock at a marker check, ``ALN_MARK_LAG`` cycles after the
marker's sync beat 0 was in delay stage 0, while the words sent before that
marker are still in its delay line. So the deskew keeps a lost lane aligned,
with its delay, for its delay less ``ALN_MARK_LAG - 1`` cycles, until the
marker reaches the output register. A lane with delay 4, for example, stays
placed for 2 cycles after its loss. The remap's sources follow
``dsk_aligned`` in the cycle of the output register, so the lane drops out
exactly at its marker. The restart rules count from the loss itself.

==================== ===== =================== ========================================
Signal               Dir   Width               Meaning
==================== ===== =================== ========================================
rxs_restart          in    1                   register restart (pulse)
rxs_cfg_valid        in    1                   the first configuration has arrived
dsk_restart          out   1                   restart every lane
dsk_delay            out   PHYS_LANES*DELAY_W  each lane's delay
dsk_aligned          out   PHYS_LANES          locked, placed and in range
dsk_out_of_range     out   PHYS_LANES          locked and out of range
dsk_t_valid          out   1                   T is set
dsk_marker_first,    out   1, 1                marker beat 0, and any marker beat, in
dsk_marker_beat                                the delay line output registers
dsk_skew_error       out   1                   a lane was found out of range (pulse)
dsk_lane_lost        out   1                   an aligned lane lost lock (pulse)
==================== ===== =================== ========================================

Remap
-----

``acf_lane_remap`` turns the labels of the aligned lanes into one select per
logical lane in two registered stages (match, then one-hot check and
encode), since labels change only at lock. Its pipeline from the delay line
outputs: the crossbar stage registers each logical lane's word and flag
through a PHYS_LANES-to-1 multiplexer, the decode stage registers the
framing symbol's decode by distance and the erasure mask, and the write
stage applies the framing rules and registers the FIFO write.
``rmp_check_beat`` is the decode of the beat that was at the delay line
outputs ``RMP_CHECK_LAG`` cycles before. The remap owns the decision to
drop a beat on a full FIFO, so the FIFO is never written when full.

==================== ===== =================== ========================================
Signal               Dir   Width               Meaning
==================== ===== =================== ========================================
rmp_wr_en            out   1                   FIFO write
rmp_wr_data          out   FIFO_W              {soc, erase, data}
rmp_check_beat       out   1                   TRAIN or IDLE beat, for the PRBS check
rmp_beat             out   1                   a beat was delivered (pulse)
rmp_erased           out   ERASED_W            erasure bits set in that beat
rmp_undecodable      out   1                   an undecodable symbol (pulse)
rmp_no_framing       out   1                   a cycle without framing source
rmp_overflow         out   1                   a beat dropped on a full FIFO (pulse)
rmp_conflict         out   1                   two aligned lanes hold one label (pulse
                                               when the conflict appears)
rmp_framing_lost     out   1                   the framing lane lost its source
                                               (pulse)
rmp_framing_source   out   1                   the framing lane has a source
rmp_framing_up       out   1                   source and no stop in force
==================== ===== =================== ========================================

Clock-crossing FIFO
-------------------

``acf_lane_cdc_fifo`` holds FIFO_DEPTH entries of FIFO_W bits (353 at the
default size). Each side keeps a binary and a gray pointer of
``log2 FIFO_DEPTH + 1`` bits, and the gray pointer crosses through
``acf_sync_bit``. ``wr_full`` is registered from the write pointer and the
synchronized read pointer and rises while one entry is still free, so a
write decided from last cycle's flag always fits. The remap gates its
registered write with the flag of the cycle. The read side reads whenever
it sees an entry and registers the entry into the ``rx_out`` registers.
Each side takes its own reset from the reset controller. The read side
enters reset before the write side and leaves it while the write side is
still in it, so it never takes a write pointer that the write side has
cleared.

The storage is the two-clock RAM wrapper ``acf_ram_2clk``, which maps 16 x
353 bits onto six ``fakeregfile_128x64`` macros (1,651 um2 by their
Liberty area) rather than flops (3,077 um2 for the storage alone), because
the macros are smaller even with their placement halo. Each macro has a
clock per port, so the storage itself is no crossing path.

Receive statistics and configuration
------------------------------------

``acf_lane_rx_stat`` takes the configuration record and answers reads, keeps
the per-lane counters (PRBS bit errors, bad markers, losses, 32 bits each,
saturating) and the receive counters (48 bits), and sends the sticky causes.
``rxs_restart`` pulses for one cycle when a configuration record with its
restart bit arrives, and a record with the clear bit clears every counter.

Registers
---------

``acf_lane_regs`` decodes APB, holds the ``clk``-side registers and checks
REPAIR writes. It sends the configuration record whenever a configuration
register is written, and again after the receive half leaves reset, and
runs the tagged reads with their time-out. All its handshake state is held
in reset while ``rx_rst_n`` is low.

Clock crossings
---------------

====================== ========= ====================== ======================================
Crossing               From, to  Carried by             Handshake
====================== ========= ====================== ======================================
FIFO pointers          both ways ``acf_sync_bit``       gray code, one bit changes per cycle
reg_cfg_req            clk, PHY  ``acf_sync_bit``       toggle; data ``reg_cfg_data`` held
                                                        from the toggle until the
                                                        acknowledge toggle returns
rxs_cfg_ack            PHY, clk  ``acf_sync_bit``       toggle, equal to the request once
                                                        the record is taken
reg_rd_req             clk, PHY  ``acf_sync_bit``       toggle; ``reg_rd_tag`` held until the
                                                        read ends
rxs_rd_ack             PHY, clk  ``acf_sync_bit``       toggle; ``rxs_rd_tag`` and
                                                        ``rxs_rd_data`` held until the next
                                                        request
rxs_cause_req          PHY, clk  ``acf_sync_bit``       toggle per cause, sent only while the
                                                        previous toggle is acknowledged;
                                                        events merge meanwhile
reg_cause_ack          clk, PHY  ``acf_sync_bit``       the synchronized request, returned
rxs_aligned,           PHY, clk  ``acf_sync_bit``       levels
rxs_framing_up
phy_rx_rst_n           PHY, clk  ``acf_sync_bit``       level, taken by the reset controller
rx_rst_n               clk, PHY  ``acf_sync_bit``       level; its output is ``phy_rst_n``
phy_rst_n              PHY, clk  ``acf_sync_bit``       level; acknowledges each move of
                                                        ``rx_rst_n``
====================== ========= ====================== ======================================

Data held stable across a crossing is sampled only after its toggle has
passed two flops, so its paths are bounded by a maximum data-path delay in
the constraints rather than timed against either clock.

Reset domains
-------------

``acf_lane_rx_reset`` makes the two resets of the receive half, and each
asserts and releases at an edge of the clock it resets. ``rx_rst_n`` resets
the FIFO's read side and the register unit's handshake state, and is a flop
in ``clk``. It falls one cycle after ``phy_rx_rst_n`` has passed a
synchronizer and rises the same way, but it moves only while the
synchronized ``phy_rst_n`` equals it, which is a four-phase handshake with
the PHY side. A request that arrives while the PHY side has not yet followed
a release is kept in ``rx_pending_q`` until it has. ``phy_rst_n`` resets
every ``phy_rx_clk`` unit and the FIFO's write side, and is ``rx_rst_n``
through a synchronizer in ``phy_rx_clk``. ``rst_n`` clears both at once.

So the ``clk`` side is already in reset when the PHY side clears its toggles,
pointers and held answer, and it ignores them until the PHY side is in
reset too. The PHY side, in its last cycles before reset, sees the ``clk``
side's toggles and read pointer return to zero and may answer a phantom
request or flag the FIFO full. Everything it does then is cleared by its
own reset before the ``clk`` side leaves reset, and the FIFO's storage is
written only at ``phy_rx_clk`` edges from the write side's own pointer, so
no entry that the read side can still take is touched.

Receive latency budget
----------------------

============================== =======
Stage                          Cycles
============================== =======
PHY input register             1
word window and shifter        1
delay line, stage 0 to output  1 + delay (0 to 8)
crossbar                       1
framing decode                 1
write stage                    1
FIFO write to read pointer     3 to 4 (synchronizer)
read and ``rx_out`` registers  1
============================== =======

The latest lane has the smallest delay. When the framing lane is the latest,
every lane's delay is at least SKEW_WORDS, so the budget holds at 16 only if
the stages above stay as listed.
