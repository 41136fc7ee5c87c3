Accordion-FEC lane block interface specification
=================================================

The lane block (``acf_lane``) sits between the adapter and the PHY. Its
transmit half spreads each 320-bit beat over the physical lanes, one 10-bit
symbol per data lane, adds a framing lane that says what each beat is, and
puts a periodic alignment marker on every lane. Its receive half takes the
lanes as the PHY delivers them, skewed by whole and partial words, aligns
every lane on its markers, puts each lane back in its logical place from the
label its marker carries, and hands the codec 320-bit beats with valid, start
of codeword and a per-symbol erasure mask. Two spare lanes replace failed
ones, and a failed lane beyond the spares is erased rather than dropped, so
RS(544,514) still corrects every word with one whole lane missing. The block
works alone and does not need the codec behind it. This page defines what is
seen at the ports and registers, and is meant to be enough to write a
reference model and a testbench from.

Build parameters
----------------

============ ======= ======= ===================================================
Parameter    Default Tests   Meaning
============ ======= ======= ===================================================
DATA_LANES   32      32      logical data lanes, one symbol each per beat
SPARE_LANES  2       2       spare physical lanes (1 to 4)
AM_PERIOD    2048    64      cycles from one marker to the next, a power of two
                             of at least 64
SKEW_WORDS   4       4       largest skew between two working lanes, in words
FIFO_DEPTH   16      16      entries of the receive clock-crossing FIFO, a power
                             of two
============ ======= ======= ===================================================

Fixed values: a lane carries ``LANE_W = 10`` bits per cycle, equal to the
symbol width, a marker is ``MARKER_BEATS = 4`` beats, and there are
``PHYS_LANES = DATA_LANES + 1 + SPARE_LANES`` physical lanes (35 by default).
Tests run at the small AM_PERIOD for speed, and the targets are measured at
the default unless stated otherwise.

Clocks and resets
-----------------

``clk`` (360 MHz) runs the transmit half, the registers and the receive
output. ``phy_rx_clk`` (360 MHz nominal) is the PHY's receive word clock, the
far end's forwarded transmit clock, so one word per lane arrives in every
cycle of it. The two may differ in phase by any amount and in frequency by up
to 1,000 ppm either way.

``rst_n`` and ``phy_rx_rst_n`` are asynchronous and active low. The
integrator releases ``rst_n`` synchronously to ``clk``, as for the other
blocks. ``phy_rx_rst_n`` may fall and rise at any time, because the block
takes both of its edges through synchronizers, and it must stay low for at
least two ``clk`` cycles to be seen. ``rst_n`` resets the whole block, the
receive half included. ``phy_rx_rst_n`` resets the receive half only (see
Resets).

Ports
-----

================ ===== ================== ==========================================
Port             Dir   Width              Meaning
================ ===== ================== ==========================================
clk              in    1                  block clock
rst_n            in    1                  reset of the whole block, active low
tx_in_valid      in    1                  transmit beat valid
tx_in_ready      out   1                  the block takes the beat in this cycle
tx_in_soc        in    1                  the beat starts a codeword
tx_in_data       in    DATA_LANES*10      transmit beat, symbol l in bits
                                          [10l+9:10l]
phy_tx_data      out   PHYS_LANES*10      one word per physical lane, lane p in
                                          bits [10p+9:10p], every cycle
phy_rx_clk       in    1                  PHY receive word clock
phy_rx_rst_n     in    1                  reset of the receive half, active low
phy_rx_data      in    PHYS_LANES*10      one word per physical lane, in
                                          ``phy_rx_clk``
phy_rx_err       in    PHYS_LANES         the PHY's error flag for each lane's
                                          word, in ``phy_rx_clk``; tied low where
                                          the PHY has none
rx_out_valid     out   1                  receive beat valid
rx_out_soc       out   1                  the beat starts a codeword
rx_out_data      out   DATA_LANES*10      receive beat
rx_out_erase     out   DATA_LANES         erasure flag of each symbol
rx_aligned       out   1                  the receive half is aligned (STATUS
                                          ALIGNED)
irq              out   1                  OR of the enabled sticky causes
psel .. pslverr  APB4                     32-bit APB4 slave, 12-bit address,
                                          ``pprot`` ignored
================ ===== ================== ==========================================

Every port but the three ``phy_rx_*`` inputs is synchronous to ``clk``. The
receive output has the codec's input format: ``rx_out_valid``,
``rx_out_soc``, ``rx_out_data`` and ``rx_out_erase`` connect to the codec's
``rx_in_valid``, ``rx_in_soc``, ``rx_in_data`` and ``rx_in_erase``. There is
no backpressure on the receive output.

Line format
-----------

Each physical lane carries 10 bits per cycle, bit 0 first on the wire, and a
lane's bit stream runs on from bit 9 of one word to bit 0 of the next. A beat
on the lanes is one cycle. Every ``AM_PERIOD`` cycles all physical lanes send
a marker of four beats in the same cycle. The other ``AM_PERIOD - 4`` beats of
the period carry, on each lane, what its label says:

================ ============ =============================================
Label            Lane         Non-marker beats
================ ============ =============================================
0 to 31          data lane l  symbol l of a DATA or DATA_SOC beat, else the
                              lane's PRBS
32               framing lane one framing symbol per beat
33 and up        spare        the lane's PRBS in every beat
================ ============ =============================================

(With other parameters the framing label is DATA_LANES and spares start at
DATA_LANES + 1.)

Framing symbols
~~~~~~~~~~~~~~~

========== ========= ========================================================
Symbol     Value     Beat
========== ========= ========================================================
TRAIN      0x1B5     training, data lanes carry their PRBS
IDLE       0x072     no data, data lanes carry their PRBS
DATA       0x32B     data beat
DATA_SOC   0x28C     data beat, first of a codeword
========== ========= ========================================================

Values are the 10-bit word with bit 0 first on the wire. The symbols are
pairwise at distance 6 or more, so the receiver decodes a framing word to the
symbol within distance 2 and treats any word at distance 3 or more from every
symbol as undecodable.

Marker
~~~~~~

========= =======================================================================
Beat      Word on every lane
========= =======================================================================
0         sync word bits [9:0]
1         sync word bits [19:10]
2         label word bits [9:0]
3         label word bits [19:10]
========= =======================================================================

The sync word is 0x86F89, the same on every lane. Shifted against itself by 1
to 9 bits, it differs in at least 8 of the overlapping bits. It is at distance
6 or more from every 20-bit window of the framing lane's symbol stream, and it
does not occur in the PRBS of any label 0 to 34 at the default AM_PERIOD.
``dv/lane/scripts/check_line_code.py`` checks these properties on the values
in the RTL.

The label word of label L (0 to 63) has L in bits [5:0], ~L in bits [11:6], L
again in bits [17:12], the parity of L in bit 18 and its inverse in bit 19.
Label words are at distance 5 or more, so any error of up to 4 bits is
detected. A label word passes its check when its fields agree and L is below
PHYS_LANES.

PRBS
~~~~

Each physical lane has its own PRBS-23 with the polynomial x^23 + x^18 + 1, in
Fibonacci form. With a 23-bit state s, each step makes the bit
``b = s[22] ^ s[17]``, shifts ``s = {s[21:0], b}`` and sends b. A lane word
takes ten steps, the first bit made going to bit 0. At every marker the state
is seeded with ``{1'b1, L[5:0], 16'hACF1}`` from the lane's label L in that
period. The first word after the marker (beat 4) is the first ten steps from
the seed, and the state advances in every non-marker beat, whether or not the
beat carries data. So a receiver can regenerate a lane's PRBS from its label
and the marker position alone.

Transmit
--------

Modes
~~~~~

The transmitter has two modes, TRAIN (reset value) and ACTIVE, set by
CTRL.TX_ACTIVE, and a free-running beat counter that places the markers.
``phy_tx_data`` is zero while ``rst_n`` is low. Counting as cycle 1 the
cycle that begins at the first rising edge of ``clk`` with ``rst_n`` high,
``phy_tx_data`` holds marker beat 0 in cycle 4, and cycles 1 to 3 carry
TRAIN beats. Markers then follow every ``AM_PERIOD`` cycles whatever the
mode.

* TRAIN: every data and spare lane carries its PRBS, the framing lane
  carries TRAIN, and ``tx_in_ready`` is low.
* ACTIVE: ``tx_in_ready`` is high in every cycle except those whose beat
  would fall on a marker beat, so with ``tx_in_valid`` always high the line
  carries exactly ``AM_PERIOD - 4`` data beats in every period. An accepted
  beat goes out as DATA, or as DATA_SOC when ``tx_in_soc`` was high, exactly
  2 cycles after it was taken (``TX_LATENCY``). A non-marker cycle with no
  beat taken two cycles before sends IDLE, with the data lanes carrying their
  PRBS.

``tx_in_ready`` is registered and never depends on ``tx_in_valid``. It is
low during reset and in the first cycle after it.

Repair map
~~~~~~~~~~

REPAIR names up to SPARE_LANES failed physical lanes. The physical lanes in
ascending order, skipping the failed ones, carry labels 0 to 32 (data lanes,
then the framing lane), and every lane left over, failed or not, carries a
spare label, numbered 33 and up in physical order. For example, with lane 5
failed, lanes 0 to 4 carry labels 0 to 4, lanes 6 to 33 carry 5 to 32, and
lanes 5 and 34 carry the spare labels 33 and 34. With no lane failed, lane p
carries label p. Each physical lane's data thus comes from one of three
neighbouring logical lanes.

Mode and map changes
~~~~~~~~~~~~~~~~~~~~

A change of CTRL.TX_ACTIVE or of REPAIR takes effect at a marker: the first
marker whose beat 0 appears on ``phy_tx_data`` at least 4 cycles after the
write's last APB cycle. The label beats of that marker already carry the new
labels, and every beat after it follows the new mode. STATUS.TX_PENDING is
high from the write until that marker's beat 0, and STATUS.TX_MODE shows the
mode in force. A write of the same value changes nothing.

A repair set may be changed only in TRAIN, requested and in force. A REPAIR
write while CTRL.TX_ACTIVE or STATUS.TX_MODE is 1, or one that names a lane
twice or a lane number at or above PHYS_LANES among its enabled fields, is
ignored, leaves REPAIR as it was, and sets the sticky cause CONFIG_ERR. So a
marker that changes the labels always follows TRAIN beats, and no data beat
sent before it waits in a delay line when the receiver's lanes unlock on the
new labels. To repair a working link, software writes CTRL.TX_ACTIVE = 0,
waits for STATUS.TX_PENDING to fall, then writes REPAIR. Lane reversal and other wiring
orders need no transmit setting, because the receiver places lanes by label.

Receive, per lane
-----------------

Bit alignment and lock
~~~~~~~~~~~~~~~~~~~~~~

The PHY delivers each lane's words on a word boundary of its own, so a lane
is skewed by a whole number of UI. Until it locks, each lane compares the
sync word at all 10 bit offsets of its bit stream in every cycle. A sighting
is an exact match of the sync word at some offset, followed by a label word
that passes its check. A lane locks on two sightings at the same offset with
the same label exactly ``AM_PERIOD`` cycles apart, and adopts that label at
lock. A lane keeps the first sighting as its candidate for exactly one period
and ignores other sightings meanwhile, so one false sighting delays a lock by
at most one period. The marker that unlocks a lane (see Locked lane) can be
the first sighting of its new search, for example when a slip has moved that
marker into the next PHY word.

Locked lane
~~~~~~~~~~~

A locked lane takes its words at the locked bit offset and checks each marker
where it is expected, one period after the last. A marker is good when its
sync word is within ``SYNC_TOLERANCE`` bit errors (register THRESH, reset 3)
and its label word passes its check and names the adopted label. A marker
whose sync word is further off or whose label word fails its check is bad.

* ``LOSS_MARKERS`` (register THRESH, reset 2, 0 acts as 1) bad markers in a
  row unlock the lane.
* A marker whose sync word is within the tolerance and whose label word
  passes its check but names another label unlocks the lane at once.
* A good marker clears the count of bad markers.

An unlocked lane is erased (below) and starts its search again. The
marker check is made before the marker has passed the lane's delay line, so
the lane keeps its place until that marker reaches the delay line outputs.
Words sent before the marker that unlocked a lane therefore keep their lane,
and the lane is erased (or, for the framing lane, delivery stops) from that
marker on. Threshold writes take effect at each lane's next marker check. Each bad marker and each
loss of lock is counted for the lane.

With a non-zero bit offset each lane word takes bits from two PHY words, and
its error flag is the OR of both words' ``phy_rx_err`` flags. A flag travels
with its word.

Common marker time and delays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive half keeps one common marker time T. A lane's marker time is the
``phy_rx_clk`` cycle of the PHY word that completes the first word of its
marker (at a non-zero bit offset, the second of the two PHY words it takes
bits from). Only the framing lane (label 32) sets T: when a lane with label
32 locks and T is not set, T is set to that lane's marker time plus
SKEW_WORDS cycles, and lanes that locked before it wait. A lane is placed at
its first marker from the one that sets T on, and a lane that locks while T
is set is placed at the marker at which it locks. Its delay is T minus its
marker time, modulo AM_PERIOD, which must lie in ``[0, 2 * SKEW_WORDS]``, so
the framing lane that sets T has a delay of SKEW_WORDS. A lane within range
is aligned: it is locked, in range and has adopted a label. A lane outside
range stays erased, sets the sticky cause SKEW, and is not placed again until
it loses lock or the lanes restart. A lane that locks again after a fault is
placed against the same T and comes back without touching the other lanes.
Its words before that marker were taken at its locked offset, so it is
delivered unerased from a beat between 2 * SKEW_WORDS - 6 beats before the
marker at which it is placed and the third beat after that marker's last
beat. Which beat exactly is free.

Every working lane is within SKEW_WORDS words (39 UI by default) of the
framing lane, so its delay fits. Taking T from the framing lane alone keeps a
lane that slipped or locked falsely from pushing the good lanes out of
range.

Restarts
~~~~~~~~

Every lane restarts its search and T is cleared when:

* the last aligned lane is lost;
* no lane with label 32 has been aligned for 4 marker periods
  (4 * AM_PERIOD cycles), counted from the later of the end of the last
  restart and the framing lane's last loss;
* software writes 1 to CTRL.RX_RESTART;
* the receive half leaves reset (see Resets).

This is how the block follows a far end that restarted its marker schedule.
A restart sets the sticky cause FRAMING_LOST when the framing lane had a
source up to it. The restart itself does not set LANE_LOST (the loss of the
last aligned lane does), but every lane it unlocks counts a loss of lock.

PRBS check
~~~~~~~~~~

In every beat that the framing symbol marks TRAIN or IDLE, and in every
non-marker beat of a lane whose label is a spare label, each aligned lane's
word is compared bit by bit with the PRBS regenerated from its label, and the
differing bits are added to the lane's PRBS error counter. A lane's framing
word and marker beats are never compared. This gives the bit error rate of
every lane in training, and of the spares and the idle beats in operation.

Receive, remap and output
-------------------------

All aligned lanes present their marker in the same cycle at the end of their
delay lines, so the rest of the path sees beats. For each logical lane
(labels 0 to 32) the receive half selects the one aligned lane that holds its
label. A label held by no aligned lane, or by two, leaves its logical lane
without a source, and two holders also set the sticky cause CONFLICT.

Erasures
~~~~~~~~

Bit l of ``rx_out_erase`` is set when data lane l has no source, when the PHY
flagged the word it came from, or when bit l of register ERASE is set. An
erased symbol's data is unspecified. Any symbol that is not erased equals the
symbol sent unless the channel changed its bits.

Framing rules
~~~~~~~~~~~~~

Marker beats are known by position and are never delivered. The framing
lane's word decides every other beat:

============== ===============================================================
Decoded        Beat
============== ===============================================================
DATA_SOC       delivered with ``rx_out_soc`` high
DATA           delivered with ``rx_out_soc`` low
TRAIN, IDLE    not delivered, PRBS checked
undecodable    delivered as a beat with ``rx_out_soc`` high and every erasure
               bit set, and counted as undecodable
============== ===============================================================

A framing word flagged by the PHY is decoded by distance like any other. The
codec closes a word that an SOC cuts short as uncorrectable and drops a beat
without SOC outside a word (Accordion-FEC interface specification, section
Receive framing, cut word and stray beat). The rules below rely on exactly
these two, so that a damaged word is always closed and flagged, never merged
with another or lost without a status.

* An undecodable symbol closes the word under way, and its 32 erasures make
  the word it opens uncorrectable.
* An undecodable symbol that comes at most 8 beats after the previous one
  (counting non-marker beats at the delay line outputs, so that 1 means the
  next beat) stops delivery at once. That beat is not delivered, and delivery
  stays stopped as if the framing lane had no source up to the first marker
  after the stop whose check on the framing lane is good. The rule holds in
  beat order: beats sent before that marker stay stopped, and delivery may
  resume with the beats after it. Undecodable symbols that arrive while
  delivery is stopped are not counted and do not count as the previous one.
  Those that arrive while delivery waits for a DATA_SOC after a break do.
* After any break in delivery, nothing is delivered until the next DATA_SOC,
  which is delivered. Breaks are: the end of a restart or of a reset of the
  receive half, the framing lane getting a source again, the end of a stop,
  and a FIFO overflow. An undecodable symbol before that DATA_SOC is counted
  but not delivered.
* While the framing lane has no source nothing is delivered, and every such
  cycle is counted in NO_FRAMING.

A framing lane that fails into noise decodes about one word in five as a
valid symbol. Between its failure and its second undecodable symbol, noise
that decodes as DATA_SOC and then DATA can still form a short word without
erasures. This is the residual risk of a framing lane failure. The framing
lane is the one lane whose loss stops traffic until it relocks or is repaired
in training.

Receive FIFO
~~~~~~~~~~~~

Delivered beats cross into ``clk`` through a FIFO of FIFO_DEPTH entries that
holds only delivered beats, so the markers keep its average input rate below
the reader's with the far clock up to 1,000 ppm fast. The read side delivers
one beat per cycle whenever the FIFO holds one. If a beat is to be delivered
while the FIFO is full, it is dropped, counted in OVERFLOWS, sets the sticky
cause OVERFLOW, and delivery resumes at the next DATA_SOC. With clocks within
the specified offset and FIFO_DEPTH of 16 the FIFO is never full.

Clock crossings
---------------

============================== ==================================================
What crosses                   How
============================== ==================================================
delivered beats, PHY to clk    the FIFO, gray-coded pointers through the
                               two-flop synchronizer
receive configuration (ERASE,  request and acknowledge handshake with the data
THRESH, restart, counter       held stable, sent again when the receive half
clear), clk to PHY             leaves reset
per-lane state and PHY-side    tagged read: select and sequence bit across, the
counters, PHY to clk           value captured and returned with the tag
sticky causes, PHY to clk      pulse synchronizers with acknowledge: events may
                               merge but are never lost
STATUS ALIGNED, FRAMING_UP,    two-flop synchronizers of levels
``rx_aligned``
reset of the receive half      the ``clk`` side follows ``phy_rx_rst_n`` through a
                               synchronizer, the PHY side follows the ``clk``
                               side through another, and each move waits for
                               the PHY side to follow the last one
============================== ==================================================

A configuration write reaches the receive half within 16 ``clk`` cycles of
its last APB cycle when the receive half is out of reset. ERASE then applies
from the next beat, and the thresholds from each lane's next marker check. A
beat that leaves ``rx_out`` 40 or more ``clk`` cycles after an ERASE write
has the new mask; earlier beats may have either.

Resets
------

Reset of ``rst_n``. The whole block resets at once, the receive half
included, because its configuration comes from the registers. After
``rst_n`` rises, the receive half leaves reset as after ``phy_rx_rst_n``
below, its ``clk`` side at the third rising edge of ``clk``. The transmitter
restarts its marker schedule in TRAIN with no lane failed, so the far
receiver loses every lane together, and after its restart rule realigns.

Reset of ``phy_rx_rst_n`` alone, as when the PHY retrains its receive clock,
resets the receive half. Each side of it enters and leaves reset at an edge
of its own clock, the ``clk`` side first, so nothing outside the receive
half sees a flop of it change between two edges of its clock:

* the ``clk`` side (FIFO read side, read and configuration handshakes, cause
  receivers, status synchronizers) enters reset at the third or fourth rising
  edge of ``clk`` after ``phy_rx_rst_n`` falls. Until then ``rx_out`` delivers
  beats as usual, each of them written completely into the FIFO before the
  fall or up to about one ``clk`` cycle after it. From that edge on
  ``rx_out_valid``, ``rx_aligned``, STATUS.ALIGNED and STATUS.FRAMING_UP are
  low and STATUS.RX_RESET is high;
* the PHY side enters reset 2 or 3 ``phy_rx_clk`` cycles later, and only
  while ``phy_rx_clk`` runs. Every lane unlocks, T is cleared, the PHY side's
  counters clear and the FIFO's write side empties. An event of the PHY side
  from about one ``clk`` cycle before ``phy_rx_rst_n`` falls until the
  receive half is out of reset may set no sticky cause;
* the transmit half and the registers keep running. A read of the PHY side
  ends with ``pslverr`` while STATUS.RX_RESET is high;
* the ``clk`` side leaves reset at the third or fourth rising edge of ``clk``
  after ``phy_rx_rst_n`` rises, but not before it has seen the PHY side in
  reset. If ``phy_rx_clk`` stops before the PHY side has entered reset, the
  ``clk`` side therefore stays in reset until the clock runs. If it stops
  later, the ``clk`` side leaves reset and PHY reads end by the time-out.
  The PHY side leaves reset 2 or 3 ``phy_rx_clk`` cycles after the ``clk``
  side;
* when the ``clk`` side leaves reset, the registers send the receive
  configuration again, and the lanes start their search once it has arrived.
  Delivery resumes at a DATA_SOC, so no partial word is delivered.

Each move of the receive half into or out of reset waits until the PHY side
has followed the one before it, which needs ``phy_rx_clk``. A fall of
``phy_rx_rst_n`` that comes while the receive half is still leaving reset
therefore takes effect once it is out, about 8 cycles later with the clock
running, and is never lost. Until then STATUS.RX_RESET is low and a read
of the PHY side is sent as usual, so with ``phy_rx_clk`` stopped in that
window it ends by the time-out.

While the logic behind a port is in reset, the port takes no transfer:
``tx_in_ready`` and ``rx_out_valid`` are low, and ``pready`` is low while
``rst_n`` is low. An APB access or a transmit beat in the first cycle after a
reset ends is handled normally (``tx_in_ready`` is low in that cycle, as
stated above).

Errors
------

======================================= ==========================================
Case                                    Behaviour
======================================= ==========================================
lane never locks                        its label has no source: a data lane is
                                        erased in every beat, a missing framing
                                        lane stops delivery; LANE_STATE shows it
lane loses lock in operation            erased from the marker that unlocked it,
                                        sticky LANE_LOST,
                                        counted for the lane, search restarts,
                                        placed against T when found again
good marker with another label          lane unlocked at once
two aligned lanes with one label        that logical lane has no source, sticky
                                        CONFLICT
lane locked but its delay out of range  stays erased, sticky SKEW, until it loses
                                        lock or the lanes restart
last aligned lane lost, or no framing   every lane restarts, T set afresh by the
lane aligned for 4 periods              framing lane
undecodable framing symbol              beat with SOC, every symbol erased,
                                        counted
second undecodable symbol within 8      delivery stops until the framing lane
beats                                   passes a marker check, then resumes at a
                                        DATA_SOC
framing lane loses its source           sticky FRAMING_LOST, nothing delivered,
                                        NO_FRAMING counts
any break in delivery                   nothing delivered until the next DATA_SOC
PHY error flag on a data lane's word    that symbol erased
more failed lanes than spares           lanes with no source erased in every beat
                                        (17 erasures in an RS(544,514) word)
FIFO full                               beat dropped, counted, sticky OVERFLOW,
                                        delivery resumes at the next DATA_SOC
illegal repair set, or a repair write   ignored, sticky CONFIG_ERR
outside TRAIN
read of the PHY side in reset, without  ``pslverr``
answer within 64 cycles, or after such
a time-out before its answer
======================================= ==========================================

Registers
---------

The APB4 slave follows the codec's conventions. An access to a register of
the ``clk`` side takes one wait state: ``pready`` is low in the first access
cycle and high in the second, and a read returns the value held in its first
access cycle. Unmapped addresses return ``pslverr`` with read data zero, and
writes to them have no effect. Writes to read-only registers are ignored
without an error. ``pstrb`` masks the bytes of writable registers, and address
bits 1:0 are ignored.

Registers marked PHY live in the receive half. A read of one sends its select
across with a tag and holds ``pready`` low until the answer with the matching
tag arrives, which takes about 10 cycles at equal clocks. The read ends with
``pslverr`` and data zero, after one wait state, when the receive half is in
reset (STATUS.RX_RESET). It ends with ``pslverr`` and data zero when no
answer has arrived 64 ``clk`` cycles after its first access cycle (a stopped
PHY clock). After such a time-out every further read of a PHY register ends
with ``pslverr`` after one wait state, until the late answer arrives or the
receive half is reset. A late answer never completes a later read.

The receive counters are 48 bits wide and read as a low word and a high word
(bits 47:32). Reading a low word captures the whole counter, and a read of
any high word returns the upper bits captured by the most recent low-word
read. They wrap. The per-lane counters are 32 bits wide and stop at
0xFFFF_FFFF.

======= ================ ====== ====================================================
Offset  Name             Access Contents
======= ================ ====== ====================================================
0x000   ID               RO     0xACF2_0001: [31:16] block code 0xACF2, [15:8]
                                major 0, [7:0] minor 1
0x004   PARAMS           RO     [7:0] PHYS_LANES, [11:8] SPARE_LANES, [15:12]
                                SKEW_WORDS, [20:16] log2 AM_PERIOD, [28:24]
                                FIFO_DEPTH
0x008   CTRL             RW     [0] TX_ACTIVE (reset 0), [1] RX_RESTART (writing
                                1 restarts every lane, reads 0), [2] CLEAR
                                (writing 1 clears every counter, reads 0)
0x00C   STATUS           RO     [0] RX_RESET, [1] ALIGNED, [2] FRAMING_UP,
                                [3] TX_PENDING, [4] TX_MODE (1 for ACTIVE in
                                force), [5] READ_BLOCKED (a timed-out read's
                                answer is outstanding)
0x010   CAUSE            RW1C   sticky causes: [0] LANE_LOST, [1] SKEW,
                                [2] CONFLICT, [3] FRAMING_LOST, [4] OVERFLOW,
                                [5] CONFIG_ERR
0x014   IRQ_EN           RW     [5:0] enables of the causes, reset 0
0x018   REPAIR           RW     per spare j, [8j+5:8j] failed physical lane and
                                [8j+7] its enable; reset 0
0x01C   THRESH           RW     [2:0] SYNC_TOLERANCE (reset 3), [10:8]
                                LOSS_MARKERS (reset 2)
0x020   ERASE            RW     [31:0] symbols erased in every delivered beat,
                                reset 0
0x024   LANE_SEL         RW     [5:0] physical lane shown by the LANE registers
0x028   LANE_STATE       PHY    [0] LOCKED, [1] ALIGNED, [2] OUT_OF_RANGE, [13:8]
                                adopted label, [19:16] bit offset, [27:24] delay
0x02C   LANE_PRBS_ERRS   PHY    PRBS bit errors of the selected lane
0x030   LANE_BAD_MARKERS PHY    bad markers of the selected lane
0x034   LANE_LOSSES      PHY    losses of lock of the selected lane
0x040   BEATS            PHY    beats delivered to the FIFO
0x048   ERASED           PHY    erasure bits set in delivered beats
0x050   UNDECODABLE      PHY    undecodable framing symbols
0x058   NO_FRAMING       PHY    cycles without a framing lane source
0x060   OVERFLOWS        PHY    beats dropped because the FIFO was full
======= ================ ====== ====================================================

Each receive counter's high word sits 4 bytes above its low word, and the
high word is read on the ``clk`` side with one wait state. Fields not listed
read zero. LANE_STATE's label, bit offset and delay are meaningful only while
the bits that own them are set (label and offset when LOCKED, delay when
ALIGNED or OUT_OF_RANGE). The bit offset is the bit of a PHY word that
carries bit 0 of the lane's word, and the delay is the one defined under
Common marker time and delays. A LANE_SEL at or above PHYS_LANES reads zero.

STATUS.ALIGNED and ``rx_aligned`` are high while T is set and the framing
lane has a source. STATUS.FRAMING_UP is high while delivery is not stopped
by missing framing (the framing lane has a source and no stop is in force).
``irq`` is high while any cause is set whose IRQ_EN bit is set.

Events on one resource
~~~~~~~~~~~~~~~~~~~~~~

* A register write and a marker in the same cycle: the write takes effect at
  the first marker at least 4 cycles after it, as above, never at a marker
  already under way.
* Two writes before a marker: the last one in force at the marker wins, and
  one marker applies both mode and map.
* RX_RESTART and a lock in the same cycle: the restart wins, the lane is
  unlocked.
* A read and a reset of the receive half: a read still waiting for its
  answer when the ``clk`` side enters reset ends with ``pslverr`` in the next
  cycle, and its answer, if it comes, is discarded. A read whose answer
  arrived before that edge completes with it. A read in the first cycle
  after ``phy_rx_rst_n`` rises ends with ``pslverr`` while STATUS.RX_RESET is
  still high, and a read once it is low waits for its answer as usual.
* A CLEAR and an event in the same cycle: the counter reads zero plus at most
  the events of the following cycles.
* A CAUSE bit written 1 in the cycle its event arrives stays set.

Counter timing. A PHY-side counter includes every event at the delay line
outputs at least 16 ``phy_rx_clk`` cycles before the read's select arrives,
which is at most 4 ``clk`` cycles after the read's first access cycle. A
CLEAR clears the counters when the configuration carrying it arrives.

Targets
-------

================================= ===================================================
Target                            Figure
================================= ===================================================
Transmit throughput               ``AM_PERIOD - 4`` beats per period with input
                                  always valid in ACTIVE
Transmit latency                  an accepted beat at ``phy_tx_data`` 2 cycles later
                                  (at most 3)
Receive order and content         every data beat sent is delivered once and in
                                  order, each symbol unchanged unless the channel
                                  changed it or its erasure bit is set, for any skew
                                  up to 39 UI, any lane order, and clocks 1,000 ppm
                                  apart either way, with the FIFO never full
Receive latency                   at most 16 ``clk`` cycles from a word of the
                                  latest lane at ``phy_rx_data`` to its beat at
                                  ``rx_out_data`` at equal clock frequencies, and
                                  constant while aligned; up to about 3 cycles more
                                  with a frequency offset
Alignment                         from the end of a reset or restart, with the far
                                  end sending, every working lane aligned and beats
                                  delivered within 4 marker periods
Lane loss                         a lane that dies is erased within LOSS_MARKERS + 1
                                  marker periods, at once for words the PHY flags;
                                  a lane that recovers is aligned again within 4
                                  marker periods, with no beat lost, repeated or
                                  changed on the other lanes
Repair                            with one or two failed lanes named in REPAIR,
                                  after training, traffic is exact on the others;
                                  with three, the third is erased in every beat
Clock                             both clocks at 360 MHz on ASAP7
================================= ===================================================

The README names the make target that measures each figure.
