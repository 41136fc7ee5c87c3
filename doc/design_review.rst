Design review
=============

The plan of the receive path, the encoder and the registers was reviewed
before design work by reviewers who had only the requirements and the plan.
Each row below is a fault they showed with a concrete case, the fix taken into
the plan, and the test or run that covers it. Test names are those of the
regression list (``make test-NAME``). A fault found later, while a unit was
designed, and a case from a second reading of the plan are in their own
tables at the end.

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
     - ``top_review_mixed``, the solver unit test's mixed-code sequences, and the Chien checker's deadline assertion on every iterated word of every top-level test
   * - 2
     - Two RS(480,452) words, one RS(256,242) word and then a stream of
       RS(64,62) words leave 10 words waiting for an engine, against an
       input queue of 8.
     - The input queue holds 16 words and carries an overflow assertion.
     - ``top_review_queue`` (peak 10 of 16) and the solver unit test
   * - 3
     - Erasure iterations that multiply only the locator and the discrepancy
       polynomial fail every pattern with errors and erasures. Decrementing
       k per erasure still fails e = 14, f = 2 and e = 7, f = 16 at t = 15.
     - Each erasure iteration multiplies the discrepancy polynomial by
       (1 + X x), shifts it, copies it to the auxiliary polynomial, keeps
       gamma and holds k at 0.
     - ``top_review_erasures``, ``top_uc4_erasures``, ``top_modes_uc4_erasures`` and the solver unit test against galois
   * - 4
     - The error value of the high-part evaluator needs the factor
       X^-(FCR+2t). With the FCR factor alone every error value is wrong
       while the verdict passes, so wrong data leaves marked corrected.
     - Each Forney queue entry carries the degree, and the lane forms the
       factor for the word's t.
     - ``top_review_positions``, ``fcr1_review_positions`` and the Chien unit tests at FCR 0 and 1
   * - 5
     - t = 2, n = 544, limit 2, FCR 0: the all-zero codeword with errors
       850, 876, 791 and 812 at symbols 3, 100, 200 and 543 has syndromes
       (5, 0, 0, 0) and a constant locator, and was passed as corrected.
       At t = 3 a degree-2 locator with two valid roots and L = 3 also
       passed.
     - A word is corrected only when deg Lambda = L, the root count is L
       and 2L - f <= 2 limit. The plan also asked for the evaluator degree
       to be below L. The RTL does not check it, because the engine's
       evaluator has degree below L whenever deg Lambda = L (the locator
       buffer entry in the microarchitecture page shows why).
     - ``top_review_t2`` and ``top_uc2_beyond``
   * - 6
     - A word cut after a long input gap was scheduled from its last beat,
       so its output slot lay in the past when the cut was seen.
     - A cut word is scheduled from the cycle before the cutting SOC.
     - ``top_review_cut_gap``
   * - 7
     - SOC on every beat makes one-beat words, about 90 in flight, against a
       word schedule of 64 and locator slots indexed by word number.
     - The word schedule has 128 entries, and only iterated words (at least
       two beats) take a locator slot.
     - ``top_review_soc_run``
   * - 8
     - After a switch from correct mode under continuous traffic, detect-only
       words never return to the short delay.
     - Detect-only beats leave at the earliest in-order cycle, and the
       interface specification states that the 4-cycle delay holds once the
       long path has drained.
     - ``top_uc5_detect``
   * - 9
     - The encoder's 30-stage chain could not meet a 16-cycle latency, and a
       16-row buffer cannot hold latency + 1 beats.
     - The chain is registered every few stages, the latency is B_MAX + 3 =
       20 cycles and the buffer has 32 rows.
     - ``top_uc5_encoder``, ``top_modes_uc5_encoder`` (latency 20 on every beat) and the encoder unit tests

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
     - ``top_uc4_erasures`` and ``top_modes_uc4_erasures`` (erasures and roots in the same cycles) and the ``compact`` unit test
   * - 11
     - RS(544,514) followed by a t = 9, 12-beat code finishes both engines
       in one cycle.
     - The older word writes the locator buffer first.
     - ``top_review_pair`` and the solver unit test
   * - 12
     - A reset in mid-word leaves the rest of the word arriving without SOC,
       and the framing-error counter is not zero after reset.
     - Stray beats before the first SOC after reset are not counted.
     - ``top_review_reset_count`` and ``top_uc6_reset_full``
   * - 13
     - At the formal size (four lanes, t <= 2) no word can be late, so a
       proof there says nothing about finding 1.
     - The deadline is an assertion checked in full-size simulation, and
       the proofs keep to ordering, one-to-one and engine occupancy.
     - the Chien checker's deadline assertion in every full-size simulation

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
       gather rows (sixteen since row 19) and in-order row writes.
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
     - ``top_detect_gap_word`` and the gap pattern of ``top_modes_uc5_encoder``

Later changes
-------------

Two changes altered the receive path after the first landing: the
detect-only status (rows 16 and 17) and the Forney gather rows (rows 19 and
20). Each was reviewed in the same way, by a reviewer who had only the
requirements, the change and its plan, and who worked the listed cases
through a simulation. Row 18 records an analysis that replaced sampled
figures and changed no RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 26 20

   * - No.
     - Failing case
     - Fix
     - Covered by
   * - 16
     - A detect-only word on a drained output whose last beat arrives in
       cycle E leaves that beat in E + 4, but its status came in E + 5,
       because the zero flag reached the corrector only with the syndrome
       record and the status waited until the beat had left the output
       register. A word cut by an SOC in cycle c had its status in c + 5.
       Use case 5 allows 4 cycles after the last beat. Serious.
     - The syndrome unit sends each word's descriptor and the zero test of
       its held sums at E + 3, a cycle ahead of the record, and the
       corrector takes its records from there. A word's rows count as gone
       once the read of its last row has issued. The status now comes in
       cycle max(l, s_prev + 1), or max(c + 4, l, s_prev + 1) for a cut
       word, as the interface specification states.
     - ``corrector`` and ``corrector_min`` (exact status cycle of every
       word), the corrector checker's status bound in every test,
       ``top_uc5_detect`` and ``top_detect_gap_word``
   * - 17
     - Review of row 16: a detect-only status decided one cycle earlier
       could meet a correct-mode status in the same cycle, or overtake it.
       Worked cases: a detect-only word of 2 and of 17 beats right behind a
       correct-mode word, two one-beat cut detect-only words behind a
       correct-mode word, SOC held high for 40 beats, a cut word after a
       300-cycle gap, a lag sweep of -6 to +6 cycles between a detect-only
       last beat and the previous status, correct to detect to correct
       switches under traffic, gaps inside detect-only words, and reset 0
       to 5 cycles after a word end. No fault was found. The ordering
       argument in the microarchitecture page was restated, because a
       detect-only status can come one cycle after the next word's last
       beat. Minor.
     - None needed in the RTL.
     - ``top_uc3_switch``, ``top_review_soc_run``, ``top_review_cut_gap``,
       ``top_uc6_reset`` and the corrector checker's assertion that two
       statuses never meet
   * - 18
     - Sampled sequences put the worst solver wait at 19 cycles and the
       latest locator write at V + 59, while an independent model of the
       same timing found waits of 26 cycles and about 2 cycles of margin.
       Neither figure could stand. Minor.
     - An exhaustive search of the solver's timing state over every legal
       code sequence (``make timing-solver``) gives a worst wait of 26
       cycles, a latest write at V + 63 against a read at V + 66 and a
       peak input queue of 13 of 16, so no sequence misses. The RTL
       matches the search cycle for cycle on its worst sequences.
     - ``solver_worst``, ``solver_mixed`` and ``top_review_solver_worst``
       (each word's wait and write cycle against the search)
   * - 19
     - Back-to-back t = 15, n = 512 words with 30 erasures each, 15 in beat
       0 and one in each of beats 1 to 15. With eight gather rows a row
       that needs four pick cycles while eight rows are in flight delays
       every later row by a cycle, and Chien can push a row in every cycle,
       so the delay never recovers. After about 20 words error rows were
       written 7 cycles after the corrector read them, and words left
       marked corrected without their correction. Serious.
     - Sixteen gather rows. An exhaustive search of the Forney timing over
       every legal sequence of root patterns (``make timing-forney``) finds
       a peak queue of 56 of 64 and a least error-row margin of 2 cycles.
     - ``chien_forney_rows`` (fails with eight rows), ``chien_forney_worst``
       and ``top_review_forney_worst`` (queue, gather rows and row write
       cycles against the search)
   * - 20
     - Review of row 19: a row still late, a queue overflow or a tag alias
       with 4-bit tags. Worked cases: two 30-root rows at a word boundary,
       a 300,000-sequence random search weighted to the worst patterns, and
       the pick and drain pointers across their wrap. No fault was found.
       The search's dominance rule is exact for the queue and the margin
       but not for the rows in flight, so the gather figure is the worst
       found rather than a bound. A late row would still leave its word
       unpoisoned. Minor.
     - The microarchitecture page says which figures are bounds. No late
       row can occur by the search, so no check on late rows was added.
     - ``chien_forney_worst`` and the Forney checker's row deadline
       assertion in every test
