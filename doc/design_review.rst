Design review
=============

The plan of the receive path, the encoder and the registers was reviewed
before design work by reviewers who had only the requirements and the plan.
Each row below is a fault they showed with a concrete case, the fix taken into
the plan, and the test or run that covers it. A row whose test column says
"not covered yet" has no test in the regression.

Serious
-------

.. list-table::
   :header-rows: 1
   :widths: 4 30 26 20

   * - No.
     - Failing case
     - Fix
     - Covered by
   * - 1
     - Mixed codes, back to back: RS(512,482), RS(512,482), RS(288,272),
       RS(512,482). Both engines are busy when the fourth word's syndromes
       arrive, and its locator would be written after its Chien slot.
     - K_CHIEN reserves 13 cycles of solver queueing, and the Forney unit has
       four lanes so that LATENCY stays within 96 cycles.
     - not covered yet
   * - 2
     - Two RS(480,452) words, one RS(256,242) word and then a stream of
       RS(64,62) words leave 10 words waiting for an engine, against an
       input queue of 8.
     - The input queue holds 16 words and carries an overflow assertion.
     - not covered yet
   * - 3
     - Erasure iterations that multiply only the locator and the discrepancy
       polynomial fail every pattern with errors and erasures. Decrementing
       k per erasure still fails e = 14, f = 2 and e = 7, f = 16 at t = 15.
     - Each erasure iteration multiplies the discrepancy polynomial by
       (1 + X x), shifts it, copies it to the auxiliary polynomial, keeps
       gamma and holds k at 0.
     - not covered yet
   * - 4
     - The error value of the high-part evaluator needs the factor
       X^-(FCR+2t). With the FCR factor alone every error value is wrong
       while the verdict passes, so wrong data leaves marked corrected.
     - Each Forney queue entry carries the degree, and the lane forms the
       factor for the word's t.
     - not covered yet
   * - 5
     - t = 2, n = 544, limit 2, FCR 0: the all-zero codeword with errors
       850, 876, 791 and 812 at symbols 3, 100, 200 and 543 has syndromes
       (5, 0, 0, 0) and a constant locator, and was passed as corrected.
       At t = 3 a degree-2 locator with two valid roots and L = 3 also
       passed.
     - A word is corrected only when deg Lambda = L, the root count is L,
       the evaluator degree is below L and 2L - f <= 2 limit.
     - not covered yet
   * - 6
     - A word cut after a long input gap was scheduled from its last beat,
       so its output slot lay in the past when the cut was seen.
     - A cut word is scheduled from the cycle before the cutting SOC.
     - not covered yet
   * - 7
     - SOC on every beat makes one-beat words, about 90 in flight, against a
       word schedule of 64 and locator slots indexed by word number.
     - The word schedule has 128 entries, and only iterated words (at least
       two beats) take a locator slot.
     - not covered yet
   * - 8
     - After a switch from correct mode under continuous traffic, detect-only
       words never return to the short delay.
     - Detect-only beats leave at the earliest in-order cycle, and the
       interface specification states that the 4-cycle delay holds once the
       long path has drained.
     - not covered yet
   * - 9
     - The encoder's 30-stage chain could not meet a 16-cycle latency, and a
       16-row buffer cannot hold latency + 1 beats.
     - The chain is registered every few stages, the latency is B_MAX + 3 =
       20 cycles and the buffer has 32 rows.
     - not covered yet

Minor
-----

.. list-table::
   :header-rows: 1
   :widths: 4 30 26 20

   * - No.
     - Failing case
     - Fix
     - Covered by
   * - 10
     - Ingress erasure compaction and Chien root compaction work on a beat
       in the same cycle, so one network cannot serve both.
     - Two instances of one compaction module.
     - not covered yet
   * - 11
     - RS(544,514) followed by a t = 9, 12-beat code finishes both engines
       in one cycle.
     - The older word writes the locator buffer first.
     - not covered yet
   * - 12
     - A reset in mid-word leaves the rest of the word arriving without SOC,
       and the framing-error counter is not zero after reset.
     - Stray beats before the first SOC after reset are not counted.
     - not covered yet
   * - 13
     - At the formal size (four lanes, t <= 2) no word can be late, so a
       proof there says nothing about finding 1.
     - The deadline is an assertion checked in full-size simulation, and
       the proofs keep to ordering, one-to-one and engine occupancy.
     - not covered yet

Found in design
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 26 20

   * - No.
     - Failing case
     - Fix
     - Covered by
   * - 15
     - Forney lanes that never take entries of two rows in one cycle: back
       to back t = 15, n = 512 words, each with 30 erasures in rows of
       1, ..., 1, 2, 2, 5, 5, 5, need 19 cycles per 16-beat word, and from
       the sixth word on the error rows are up to 21 cycles late, so wrong
       data would leave marked corrected.
     - The lanes take up to four entries per cycle across rows, with eight
       gather rows and in-order row writes.
     - ``chien_backlog`` unit test

Second review
-------------

A second reading of the plan found one more case.

.. list-table::
   :header-rows: 1
   :widths: 4 30 26 20

   * - No.
     - Failing case
     - Fix
     - Covered by
   * - 14
     - A 17-beat detect-only word with beats 0 to 4 in cycles 0 to 4, idle
       cycles 5 to 9 and beats 5 to 16 in cycles 10 to 21 has V = 5. Output
       scheduled from V starts in cycle 9, a delay of 9 for beat 0, and a
       gapless word must start leaving before its V is known. The encoder at
       a latency of 16 has the same fault.
     - Each detect-only beat leaves D_BYPASS cycles after its arrival, or
       right after the previous output beat if that is later, with gaps
       allowed inside the word. The encoder latency is B_MAX + 3, so V is
       known before a word's first beat leaves.
     - not covered yet
