Accordion-FEC interface specification
=====================================

Accordion-FEC decodes and encodes Reed-Solomon codes over GF(2^m) for one
direction pair of a die-to-die adapter. The receive side takes one beat of
``LANES`` symbols per clock, corrects errors and erasures and hands every word
on after a constant latency with its status. The transmit side encodes at the
same rate. Both sides take their code from APB registers, and a new code takes
effect at the next start of codeword. This page defines what is seen at the
ports and registers. Everything a testbench needs is here.

Build parameters
----------------

============== ========= ====================================================
Parameter      Default   Meaning
============== ========= ====================================================
SYM_W          10        symbol width m, field GF(2^m)
LANES          32        symbols per beat
T_MAX          15        largest t
N_MAX          544       largest n
FIELD_POLY     0x409     primitive field polynomial (x^10 + x^3 + 1), alpha = x
FCR            0         first consecutive root exponent, 0 or 1
ERASURE_EN     1         erasure decoding present
ENCODER_EN     1         transmit encoder present
DETECT_EN      1         detect-only mode present
HISTOGRAM_EN   1         errors-per-word histogram present
============== ========= ====================================================

The shipped builds are the default and the build with the four features
removed. Derived figures used below are ``B_MAX = ceil(N_MAX/LANES)`` (17),
``LATENCY`` (95 cycles in the default build), ``D_BYPASS`` (4 cycles) and
``ENC_LATENCY = B_MAX + 3`` (20 cycles, and never below 10 in small builds).

Ports
-----

All ports are synchronous to ``clk`` (360 MHz). ``rst_n`` is an asynchronous
active-low reset, released synchronously to ``clk`` by the integrator. Symbol
``i`` of a beat is carried on bits ``[i*SYM_W +: SYM_W]`` of the data bus.

================= ===== ======================================================
Port              Dir   Meaning
================= ===== ======================================================
clk               in    clock
rst_n             in    asynchronous reset, active low
rx_in_valid       in    receive beat valid
rx_in_soc         in    the beat is the first of a codeword
rx_in_data        in    ``LANES*SYM_W`` bits of received symbols
rx_in_erase       in    one erasure flag per lane
rx_out_valid      out   output beat valid
rx_out_soc        out   the beat is the first of a word
rx_out_data       out   corrected (or passed) symbols
rx_out_poison     out   the beat belongs to an uncorrectable word
rx_sts_valid      out   one word status
rx_sts_uncorr     out   word not corrected (see Word status)
rx_sts_detect     out   word was handled in detect-only mode
rx_sts_cut        out   word was cut short by an early SOC
rx_sts_symbols    out   symbols changed by the correction (0 to 2*T_MAX)
rx_sts_bits       out   bits changed by the correction
rx_sts_erasures   out   erasures marked on the word, saturating at 2*T_MAX+1
tx_in_valid       in    transmit beat valid
tx_in_soc         in    the beat is the first of a codeword
tx_in_data        in    message symbols in codeword framing
tx_out_valid      out   encoded beat valid
tx_out_soc        out   first beat of an encoded word
tx_out_data       out   encoded symbols
tx_out_cut        out   the beat belongs to a word cut short by an early SOC
psel ... pslverr  APB4  32-bit APB4 slave, 12-bit address (``pprot`` ignored)
================= ===== ======================================================

Codes
-----

A code is the tuple (n, t, limit, mode). The code has ``2t`` parity symbols
and corrects any pattern of e errors and f erasures with ``2e + f <= 2*limit``.
A code is legal when all of these hold:

* ``1 <= t <= T_MAX``,
* ``n <= N_MAX``,
* ``n > LANES * t``, which is ``ceil(n/LANES) >= t + 1``,
* ``limit <= t``,
* mode is correct, or detect-only in a build with ``DETECT_EN``.

A word has ``B = ceil(n/LANES)`` beats and starts beat-aligned. Symbol ``p``
of the word (``p = LANES*beat + lane``) is the coefficient of degree
``n - 1 - p`` of the codeword polynomial, so the first symbol is the highest
degree and the last ``2t`` symbols are parity. The last beat carries
``pad = LANES*B - n`` pad lanes at its top lanes. Pad lanes take no part in
decoding, are never corrected and leave exactly as they came in. A codeword
c(x) has ``c(alpha^(FCR+j)) = 0`` for ``j = 0 .. 2t-1``.

For example, the default code RS(544,514) has n = 544, t = 15 and 17 full
beats. The code n = 528, t = 7 has 17 beats, and its last beat has 16 pad
lanes.

Receive framing
---------------

A beat with ``rx_in_valid`` and ``rx_in_soc`` starts a word under the active
receive code, and the word ends after its B-th valid beat. Idle cycles
(``rx_in_valid`` low) may fall anywhere, inside a word too. ``rx_in_soc`` is
ignored when ``rx_in_valid`` is low.

* Cut word. An SOC beat that arrives before the current word has all B beats
  ends that word early. The cut word keeps the k beats it received and is
  passed on as described below. The SOC beat starts the next word.
* Stray beat. A valid beat without SOC outside a word is dropped and counted
  as a framing error. Beats before the first SOC after reset are dropped
  without being counted.
* Erasures. ``rx_in_erase[i]`` marks symbol i of the beat as erased. Flags on
  pad lanes and on stray beats are ignored. Without ``ERASURE_EN`` the whole
  mask is ignored.

Receive timing
--------------

Each word has a virtual start V. With E the cycle of its last beat on the
input port and k the number of beats it has, ``V = E - k + 1``. For a cut word
E is the cycle before the cutting SOC. For a word without gaps V is the cycle
of its first beat.

Correct mode. Output beat b of the word is driven in cycle ``V + LATENCY + b``
with ``rx_out_valid`` high, as one burst of k beats, and ``rx_out_soc`` high on
beat 0. The latency from first beat in to first beat out is therefore exactly
``LATENCY`` for a word without gaps, whatever its content. A gap of g cycles
inside a word delays that word's output by g cycles. Output gaps appear only
between correct-mode words.

Detect-only mode. Beat b of a word that arrives in cycle ``a_b`` leaves in
cycle ``max(a_b + D_BYPASS, o_prev + 1)``, where ``o_prev`` is the cycle of
the previous output beat. Gaps can appear inside a detect-only word. When the
output is drained, every beat has exactly ``D_BYPASS`` cycles of delay. After
a correct-mode word, detect-only beats wait for it and so run at a longer
delay. Each idle input cycle brings them one cycle closer to ``D_BYPASS``,
because the output never runs faster than the input. A correct-mode word that
follows detect-only words still leaves at ``V + LATENCY``, which is always
after the previous word's last beat.

Words leave in the order they arrived, exactly once each, with every beat
received (stray beats excepted). There is no backpressure.

Word status
-----------

Every word, cut words included, produces exactly one status transfer with
``rx_sts_valid``, in word order, so a detect-only status never overtakes the
status of an earlier correct-mode word. A status can come after the next
word's first beat. For a correct-mode word the status comes exactly 2 cycles
after its last output beat.

For a detect-only word, let l be the cycle of its last output beat and
``s_prev`` the cycle of the previous word's status. The status of a complete
detect-only word comes no later than cycle ``max(l, s_prev + 1)``. When the
output has drained, l is ``E + D_BYPASS``, so the status comes at most
``D_BYPASS`` cycles after the word's last input beat, together with its last
output beat. A detect-only status never comes before the word's last output
beat.

A cut detect-only word is known to have ended only when the cutting SOC
arrives, in cycle c. Its status comes no later than cycle
``max(c + D_BYPASS, l, s_prev + 1)``. The verdict of a cut word needs no
syndromes, because it is always uncorrectable.

For example, take a drained output and a detect-only word whose beats arrive
in cycles 100 to 116. They leave in cycles 104 to 120, and the status comes in
cycle 120 at the latest. Had the word stopped after three beats (cycles 100 to
102) and an SOC in cycle 110 cut it, its last beat would leave in cycle 106
and the status would come in cycle 114 at the latest.

===================== =======================================================
Field                 Value
===================== =======================================================
rx_sts_uncorr         1 when the word was not corrected: decoding failed,
                      ``f > 2t``, or the word was cut. In detect-only mode,
                      1 when any of the 2t syndromes is non-zero or the word
                      was cut.
rx_sts_detect         1 for a word handled in detect-only mode
rx_sts_cut            1 for a cut word (a framing error)
rx_sts_symbols        number of output symbols that differ from the input,
                      0 unless the word was corrected
rx_sts_bits           number of output bits that differ from the input
rx_sts_erasures       erasures marked on the word's non-pad lanes,
                      saturating at 2*T_MAX+1 (always 0 without ERASURE_EN)
===================== =======================================================

Decoding outcome
----------------

In correct mode a complete word with f erasures (``f <= 2t``) is decoded
against the code's ``limit``. Let e be the number of symbols in error outside
the erased positions.

* If ``2e + f <= 2*limit``, the output is exactly the sent codeword and the
  word is corrected.
* Otherwise the decoder either finds a codeword c whose distance from the
  received word satisfies ``2e' + f <= 2*limit`` (e' counting changed
  positions that were not erased), and outputs c as corrected, or it marks the
  word uncorrectable. A corrected word is always a codeword.
* An uncorrectable word, a word with ``f > 2t`` and a cut word leave
  bit-exact as received, with ``rx_out_poison`` high on every beat and
  ``rx_sts_uncorr`` set.

Note that the radius counts erasures whether or not the erased symbols are
wrong. A word with ``2*limit < f <= 2t`` is therefore uncorrectable even when
it arrived clean, and with limit 0 any erasure makes a word uncorrectable.

Since both outcomes of the second case are bounded-distance decoding, the
result is unique: there is at most one codeword within the radius, and the
word is corrected exactly when one exists. A reference model decoding to the
same radius predicts every output bit.

In detect-only mode no correction is attempted. Data leaves as received,
``rx_out_poison`` stays low (the verdict is not known when the beats leave),
and the status reports the syndrome check.

Code switching
--------------

Software writes a code to ``RX_CODE``. An illegal code sets the sticky
``CFG_ERR`` flag and changes nothing. A legal code becomes pending and is
taken as the active code by the next SOC beat, which then decodes under it
with every following word. A legal code written while another is pending
replaces it. An APB write that completes in the same cycle as an SOC beat on
the port does not apply to that word: the word takes the code that was pending
before the write, and the written code applies from the next SOC. The
transmit code ``TX_CODE`` behaves the same way at ``tx_in_soc``.

Transmit encoder
----------------

The encoder takes words in codeword framing under the active transmit code
(n, t). Symbols ``0 .. n-2t-1`` are the message. The parity lanes and the pad
lanes of the input are ignored. The output word carries the message unchanged,
the 2t parity symbols in positions ``n-2t .. n-1`` and zero on pad lanes, so
that it is a codeword as defined above.

Framing matches the receive side: gaps inside a word are allowed, a cut word
(early ``tx_in_soc``) leaves with the beats received exactly as they came in
and with ``tx_out_cut`` high on each of its beats, and stray beats are
dropped. Beat b of a word leaves in cycle
``V + ENC_LATENCY + b``, with V defined as on the receive side. Without
``ENCODER_EN`` the transmit outputs stay low.

Registers
---------

The APB4 slave is on ``clk``. Every access takes one wait state: ``pready`` is
low in the first access cycle and high in the second. Unmapped addresses
return ``pslverr`` with read data zero, and a write to them has no effect.
Writes to read-only registers are ignored without an error. ``pstrb`` masks
bytes of writable registers, and a code register write applies the bytes given
on top of the register's current value before the legality check. Counters are
48 bits wide and read as a low word and a high word (bits 47:32). Reading the
low word captures the whole counter into one capture register shared by all
counters, and a read of any high word returns the upper bits captured by the
most recent low-word read. Address bits 1:0 are ignored.

======= ============ ====== ==================================================
Offset  Name         Access Contents
======= ============ ====== ==================================================
0x000   ID           RO     0xACF0_0100: [31:16] block code 0xACF0,
                            [15:8] major and [7:0] minor release (1.0)
0x004   FEATURES     RO     [0] erasures, [1] encoder, [2] detect-only,
                            [3] histogram, [4] FCR, [15:8] LANES,
                            [23:16] T_MAX, [31:24] SYM_W
0x008   CTRL         WO     [0] CLEAR: writing 1 clears every counter
0x00C   STATUS       mixed  [0] CFG_ERR (RW1C), [1] RX_PENDING (RO),
                            [2] TX_PENDING (RO)
0x010   RX_CODE      RW     [9:0] N, [19:16] T, [27:24] LIMIT, [31] DETECT
0x014   RX_ACTIVE    RO     active receive code, same layout
0x018   TX_CODE      RW     [9:0] N, [19:16] T (LIMIT and DETECT read 0).
                            A write ignores every other bit and is legal
                            or illegal by n and t alone.
0x01C   TX_ACTIVE    RO     active transmit code, same layout
0x040   WORDS        RO     words output (low 0x040, high 0x044)
0x048   CORR_WORDS   RO     corrected words with at least one symbol changed
0x050   UNCORR_WORDS RO     words with ``rx_sts_uncorr``
0x058   CORR_SYMS    RO     sum of ``rx_sts_symbols``
0x060   CORR_BITS    RO     sum of ``rx_sts_bits``
0x068   FRAME_ERRS   RO     cut words plus counted stray beats of the
                            receive side only (the encoder's are not
                            counted)
0x080   HIST0..15    RO     words with ``rx_sts_uncorr`` clear and 0, 1, ..
                            15 or more changed symbols, detect-only words
                            included, bin i at 0x080 + 8*i
======= ============ ====== ==================================================

Fields not listed read zero. ``RX_CODE`` and ``TX_CODE`` read back the last
legal value written (the pending or active code). After reset both hold the
default code: n = N_MAX, t = T_MAX, limit = T_MAX, correct mode.

Words with ``rx_sts_uncorr`` clear and zero changed symbols are counted in
WORDS and in histogram bin 0. Without ``HISTOGRAM_EN`` the histogram reads
zero. TX_CODE
writes in a build without the encoder are checked and stored, and have no
other effect.

A word shows in the counters from the second cycle after its status, and a
counted stray beat from the third cycle after it arrived. A read returns the
value held in its first access cycle, the cycle before ``pready`` is high.
For example, a counter read that completes three or more cycles after a
word's status includes that word, and one that completes in the status cycle
or the two cycles after it does not. A CLEAR write that completes in cycle w
clears every word whose status came in cycle w or earlier and every stray
beat that arrived in cycle w - 1 or earlier. Later ones are counted after
the clear.

Reset
-----

Reset clears all control state. The outputs are low during reset and in the
first cycle after it. Words in flight are lost, and no partial word leaves
after reset. The ingress waits for the next SOC, the counters read zero and
the codes return to their defaults. The APB port returns ``pready`` only for
accesses that start after reset ends.

Build options
-------------

A removed feature leaves the ports unchanged. Its inputs are ignored, its
outputs read zero, its register fields read zero, and FEATURES says what is
present. Without ``DETECT_EN`` a code with DETECT set is illegal.
