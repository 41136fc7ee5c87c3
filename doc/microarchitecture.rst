Accordion-FEC microarchitecture
===============================

The receive path is a fixed pipeline in which only the key-equation solver
has a variable delay. Every word is scheduled from its virtual start V, so the
Chien search of a word starts at ``V + K_CHIEN`` and its output at
``V + LATENCY`` whatever the code or the error count. This page describes the
units, the records that pass between them and the cycle budget that ties them
together. Port-level behaviour is in the interface specification.

Units
-----

============== ===============================================================
Module         Job
============== ===============================================================
acf_ingress    input register, framing from the active code, code switch at
               SOC, pad lanes, erasure list, word descriptor, row addresses
acf_compact    prefix-count compaction of marked lanes (erasures, roots)
acf_syndrome   2*T_MAX syndromes by Horner over beats, pad correction
acf_solver     16-word input queue, two engines issued in order, locator
               buffer of 64 slots
acf_ribm       one inversionless reformulated Berlekamp-Massey engine
acf_chien      locator and evaluator at LANES positions per beat, roots
               compacted into the Forney queue, root count check
acf_forney     64-entry queue, four lanes, sixteen gather rows, error rows
acf_corrector  delay and error buffers, word schedule, output and status
acf_rx         the receive path, ingress through corrector, as one module
acf_encoder    systematic encoder with its own schedule and buffer
acf_regs       APB4 registers, code shadows, counters, histogram
acf_ram_1r1w   RAM wrapper, register-file macros above 4,096 bits
============== ===============================================================

Shared definitions live in two include files: ``acf_gf.vh`` (field
arithmetic as functions, usable at elaboration and in logic) and
``acf_defs.vh`` (derived sizes, timeline offsets and record layouts).

Timebase and timeline
---------------------

Ingress runs a free-running 8-bit cycle counter, ``ing_ts_now``. A beat on
the input port in the cycle where the counter reads c has arrival time c. All
schedules compare against the counter modulo 256, which is safe because no
word waits longer than about 120 cycles.

The timeline for a word with virtual start V and k beats, in counter cycles,
is the contract between units:

===================================== =======================================
Event                                 Cycle
===================================== =======================================
row of beat b written to delay buffer arrival + 1
word end and zero flag (complete)     E + 3
word end and zero flag (cut word)     E + 4 (the cutting SOC is at E + 1)
syndrome record (complete word)       E + SYN_DELAY (E + 4)
syndrome record (cut word)            E + 5
locator buffer slot written           before V + K_CHIEN
Chien reads the slot                  V + K_CHIEN
roots of beat b pushed to Forney      at most V + K_CHIEN + b + CHIEN_PUSH
verdict strobe                        at most V + LATENCY - 3
error row of beat b written           at most V + LATENCY + b - 3
delay and error rows of beat b read   V + LATENCY + b - READ_LEAD
output beat b                         V + LATENCY + b
correct-mode status                   V + LATENCY + k + 1
===================================== =======================================

With the default parameters ``K_CHIEN`` = 66 and ``LATENCY`` = 95. Both are
computed in ``acf_defs.vh``: K_CHIEN covers the 17 beats of the longest word,
4 cycles to the syndrome record, 31 cycles of engine load and iterations, 13
cycles of slack for the solver queue and 2 cycles of locator buffer write and
read. Shorter words and smaller t leave more slack, and "Solver timing" below
shows that every legal sequence fits. LATENCY adds 4 cycles of Chien evaluation and compaction, 17 cycles of
Forney queue backlog (60 roots through four lanes), 5
cycles of Forney lane and row write and 3 cycles of buffer read and output.

Records
-------

Word descriptor (``WD_*`` fields, ``WD_W`` bits), built by ingress when a word
ends and carried with the word to every later unit:

========= ================================================================
Field     Meaning
========= ================================================================
SEQ       word sequence number, modulo 128
VTS       virtual start V, counter value
K         beats received
ROW       delay-buffer row of beat 0 (beat b is at ROW + b modulo 128)
N, T, LIM code of the word
DET       detect-only mode
B, PAD    beats of the code and pad lanes of its last beat
CUT       cut by an early SOC
F         erasures on non-pad lanes, saturating at 2*T_MAX + 1
ITER      the word goes through the solver: correct mode, not cut, F <= 2T
SLOT      locator buffer slot, allocated in order to iterated words only
========= ================================================================

Erasure list: ``NSYN`` entries of ``SYM_W`` bits. Entry j is
``X_j = alpha^d_j`` for the j-th erased position in word order, where d_j is
its degree ``n - 1 - p``. Entries at and past F are zero.

Syndromes: ``NSYN`` entries. Entry j is ``S_j = r(alpha^(FCR+j))``, with the
pad lanes excluded and the degree convention of the interface specification.
Entries j >= 2t of the word are computed too and ignored downstream. The
record's zero flag says that ``S_0 .. S_2t-1`` are all zero.

Locator buffer entry (``LB_*`` fields, ``LB_W`` bits):

===== =====================================================================
Field Meaning
===== =====================================================================
LAM   errata locator Lambda_0 .. Lambda_NSYN, scaled by any non-zero
      constant, with Lambda(X_j^-1) = 0 at every errata position
OMG   high-part evaluator H_0 .. H_NSYN-1 left by the engine; for a
      decodable word it satisfies Lambda(x) S(x) = Omega(x) + x^2t H(x)
      with deg Omega < 2t and S(x) = sum of S_j x^j for j < 2t
LEN   BM length L
OK    deg Lambda = L and 2L - F <= 2 LIM (deg H < L follows from
      deg Lambda = L, because S is cut to 2t terms)
===== =====================================================================

The error value at a root with degree d and ``X = alpha^d`` is
``e = X^-(FCR+2t) * H(X^-1) / Lambda_odd(X^-1)``, where ``Lambda_odd`` is the
sum of the odd-degree terms of Lambda.

Forney queue entry (``FE_*`` fields, ``FE_W`` bits), one per root found on a
valid lane: LANE, DEG (degree d), OMG (``H(X^-1)``) and ODD
(``Lambda_odd(X^-1)``). Entries of one beat are pushed together with the
beat's row and the word's t.

Unit interfaces
---------------

Ingress to corrector, in the cycle after arrival: ``ing_row_wr_s1`` with the
row address, data, first-beat flag, detect-only flag and arrival time. Every
accepted beat is written once, in order. Stray beats are not written.

Ingress to syndrome, two cycles after arrival: ``ing_beat_valid_s2`` with
first-beat flag and data, pad lanes zeroed. ``ing_wend_valid_s2`` carries the
descriptor and erasure list of a word that ends. For a complete word it is in
the same cycle as the word's last beat. For a cut word it is in the cycle of
the cutting SOC's beat. The syndrome unit returns ``syn_rec_*`` exactly two
cycles after ``in_wend_valid``, with the syndromes of the beats since the
last first beat when the word is complete. One cycle after
``in_wend_valid`` it already gives ``syn_end_*``, the descriptor and the zero
flag. The flag is a zero test of the held sums before the pad scaling, which
cannot turn a non-zero sum into zero. It is combinational (a 300-bit OR tree
behind the sum registers) and goes to the corrector without another register,
because a detect-only status must leave with the word's last beat.

Syndrome record consumers: the solver queues iterated words, and the Chien
unit keeps the descriptor of iterated words in its own schedule. The
corrector takes ``syn_end_*`` instead and stores every descriptor in its word
schedule with the zero flag.

Code switch: ``ing_code_take`` is asserted in the port cycle of the SOC beat
that takes the pending code, and ``ing_code_active`` follows one cycle later.
The register block clears its pending flag at the end of that cycle unless a
legal write completes in the same cycle, in which case the new code stays
pending. Ingress reads ``reg_rx_pend_*`` combinationally in the port cycle, so
they must come straight from flops.

Solver: issues queued words in order to a free engine (the lower engine when
both are free), runs exactly 2t iterations whatever F and writes the result
into the word's slot through one write port, the older word first when both
engines finish together. The cycle accounting and its worst cases are in
"Solver timing" below. The locator buffer read port (``chn_lb_rd_en``,
``chn_lb_rd_slot``) returns the entry and a written flag one cycle later and
clears the flag. A read and a write of one slot in the same cycle return the
old entry with the flag clear.

Chien: at ``V + K_CHIEN`` reads the slot of the oldest scheduled word,
evaluates beat b of the word no later than ``V + K_CHIEN + b + CHIEN_PUSH``,
pushes the roots found on valid lanes (``chn_fq_*``), counts them, and at
the end of the word sends ``chn_vrd_*`` with
``ok = written && OK && roots == L``.

Forney: drains up to four entries per cycle in queue order, across row
boundaries. Each row in flight holds one of sixteen gather rows, where the
values are placed at their lanes, and the oldest finished row is written,
once, in order and at most one row per cycle (``fny_err_*``). The pick stops
at the first entry of a row when all gather rows are busy. Rows without roots
are not written. Taking entries of one row only per cycle would be simpler,
but a word whose roots are spread over many beats (for example 30 erasures in
rows of 1, 1, ..., 2, 2, 5, 5, 5) then needs more cycles than it has beats,
and back-to-back words fall behind.

Chien pushes the roots of beat b at exactly V + K_CHIEN + b + 4 and sends the
verdict two cycles after the last push. It pushes nothing for a word whose
slot was not written, whose OK bit is clear or whose locator is zero, because
that word's verdict fails anyway.

Corrector: owns the delay buffer, the error buffer with one valid bit per
row (set by a Forney write, cleared by an ingress write of the same row) and
the word schedule of 128 descriptors, verdicts and zero flags indexed by
SEQ. It reads beat b at ``V + LATENCY + b - READ_LEAD``, applies the error
row when the word's verdict is ok and the row is valid, and drives the output
and status of the interface specification. Changed symbols and bits are
counted on the applied error rows.

One status per word comes from an in-order walker over the word schedule. A
correct-mode status comes from the end of the statistics pipeline, two cycles
after the word's last beat, and always belongs to the word at the walker. The
walker gives a detect-only status in the first cycle in which three things
hold: the walker has reached the word, the word's record is known (it is used
in its arrival cycle, E + 3 or E + 4 for a cut word), and the read of the
word's last row issued in an earlier cycle, so that row reaches the output no
later than the status. The status thus comes in cycle ``max(l, s_prev + 1)``,
or ``max(c + D_BYPASS, l, s_prev + 1)`` for a word cut by an SOC in cycle c,
which is exactly the bound of the interface specification and never before
the last beat. For a drained word that is E + 4, together with its last beat.

A detect-only status never meets a correct-mode one. Every word has at least
one beat, and a cutting SOC is the next word's first beat, which leaves
D_BYPASS cycles after it at the earliest. By induction over the words, a
detect-only status therefore comes at most one cycle after the next word's
last beat, while a correct-mode status comes two cycles after its own last
beat. For example, a correct-mode word followed by two one-beat cut
detect-only words gives the first of them its status one cycle after the
second one's beat leaves. The
checker asserts that the two never meet, and that every detect-only status
is within the bound measured from the row stamps (``a_detect_status_bound``).

Encoder: framing and code switch (``acf_enc_frame``), a second syndrome
instance over the message with parity and pad lanes zeroed, the evaluator
chain with the per-(t, i) scaling and the pad rotation (``acf_enc_parity``),
and the schedule with a 32-row output buffer (``acf_enc_out``). The framing
sees a word end at E + 1 and the syndromes arrive at E + 4. The chain runs in
11 register groups of two or three stages, and the parity tail register is
loaded at E + ENC_LATENCY - 2 and held for beats B - 2 and B - 1. The next
complete word ends at least two cycles later, so the tail is never
overwritten early. Buffer reads start two cycles before each output beat, and
beat b of a word leaves at V + ENC_LATENCY + b. ``enc_code_take`` is asserted
in the SOC's own port cycle, as on the receive side.

Solver timing
-------------

The solver is the one step of the receive path whose delay depends on the
words before. A complete word of B beats whose last beat arrives at E has
``V = E - B + 1``, and its syndrome record reaches the solver at
``R = E + 4 = V + B + 3``. Words in detect-only mode, cut words and words with
F > 2t never reach the solver, so they only take input time, like a gap. Two
records are therefore at least the later word's B cycles apart, and a legal
code has B >= t + 1.

=========================== ================================================
Cycle                       Event
=========================== ================================================
R                           record arrives, queued unless it can load now
L >= R                      load into the first free engine, queue head
                            first, at most one load per cycle
L + 1 .. L + 2t             iterations
L + 2t + 1                  done flag, engine released unless the other
                            engine is also done and holds the older word
release + 1                 locator write W
V + K_CHIEN                 Chien read, so W must be at most V + 65
=========================== ================================================

An engine released in a cycle can be loaded in that same cycle, and a record
that finds the queue empty and an engine free loads in R through the bypass.
So ``W = V + B + 2t + 5 + wait + tie``, where the wait is L - R and the tie is
one cycle when the word lost the write port to an older word that finished in
the same cycle. A 17-beat word with t = 15 and no wait is written at V + 52.

Mixed codes are what make words wait: a t = 15 word holds an engine for 31
cycles while short words arrive every 2 cycles. We found the worst case with
an exhaustive search (``make timing-solver``). A word's timing depends only on
the words before it, because issue is in order and a younger word never takes
the write port from an older one. The search therefore walks every solver
state that a legal sequence can reach (both engines' cycles to done, the age
bit and the t of each queued word) with an edge for an idle cycle and one for
a record of every t that the spacing allows. It visits 7.4 million states in
about 40 seconds and fails if any word misses its deadline or the queue
overflows.

============================================= ============ ===========
Figure                                        Worst case   Limit
============================================= ============ ===========
Wait from record to load                      26 cycles    none
Locator write                                 V + 63       V + 65
Input queue                                   13 words     16
Locator slots, from allocation to Chien read  33           64
============================================= ============ ===========

For a given t the worst wait is 27 - t cycles and the latest write is
V + 2t + 33, which is that wait on the shortest legal word (B = t + 1). So a
t = 1 word waits longest and a 16-beat t = 15 word has the least margin. In
the sequence that gives V + 63, pairs of 16-beat t = 15 words arrive 16 cycles
apart with a short word after each pair. The short word waits for an engine
and then finishes in the same cycle as a t = 15 word, and each round leaves
the next t = 15 word waiting a little longer, up to 12 cycles. The peak queue
comes from 2-beat words arriving back to back while both engines hold t = 15
words.

Every worst sequence can be produced through the register port. A code
change needs a write that completes between the two words' SOCs, at most one
write every 3 cycles, and the search checks this for each sequence it reports.
The slot figure does not depend on the solver, because a slot is held from the
word's end at ingress to its Chien read, and 2-beat words back to back hold
the most.

``dv/tests/cases/solver_worst.words`` holds the three worst sequences, and
``solver_worst_mixed.words`` holds 600 random words of every kind. The search
writes both, each with an ``.expect`` file that gives every iterated word's
wait and write cycle. With ``+solver_expect=FILE`` the solver checker compares
the RTL with it word by word and fails on any difference. It takes V from the
record cycle and checks that the Chien read comes at exactly V + K_CHIEN.

Forney timing
-------------

A row pushed in cycle P must be written by P + 22, one cycle before the
corrector reads it at ``V + LATENCY + b - READ_LEAD`` = P + 23. Its path
through the unit is fixed by the rows ahead of it:

============================== ===========================================
Step                           Cycle
============================== ===========================================
push                           P
entries can be picked          from P + 1, after every older entry
pick                           up to four entries per cycle, the first
                               entry of a row only while fewer than 16
                               rows are in flight
row complete in its gather row pick of its last entry + 5
drain                          the first cycle in which the row is complete
                               and every older row has drained
error row write                drain + 1
============================== ===========================================

So a row of up to four roots pushed in cycle P with the unit empty is written
in P + 7. The error buffer takes one row per cycle, and Chien can push a row in
every cycle for as long as words keep coming, because every legal code allows
a root in every beat. The unit therefore has no spare row bandwidth, and a
delay that one row picks up passes to every row behind it until a beat without
roots comes by. With eight gather rows a row that needed four pick cycles while
eight rows were in flight delayed every later row by a cycle, and back-to-back
t = 15, n = 512 words with 15 erasures in beat 0 and one in each later beat
fell a cycle behind per word. Sixteen gather rows are enough that the pick is
never held.

``make timing-forney`` builds ``dv/analysis/forney_timing.cpp`` and searches
every legal sequence of root patterns: words back to back or with gaps, t from
1 to 15, B from t + 1 to 17, any spread of up to 2t roots over the beats, with
cut, detect-only and non-iterated words as idle cycles. The search state is the
next free pick position, the drain cycles of the last 16 rows and the word in
progress. This is exact because older rows never wait for younger ones, and a
dominance rule keeps it small. The program replays each worst sequence in a
register-level model of the unit and fails on a late row or a queue overflow.
It runs in about 10 seconds. The dominance rule is exact for the queue and
the row margin, whose times are maxima of sums, but not for the number of
rows in flight. The gather figure and the absence of held picks below are
therefore the worst the search met, not a bound. The margin holds either
way, because the search times a held pick as the unit does. The worst cases
are:

======================== ======== ======= ==================================
Figure                   Worst    Limit   Sequence
======================== ======== ======= ==================================
Forney queue             56       64      30 roots in the last beat of a
                                          16-beat word, 30 in the first beat
                                          of the next
Gather rows in use       15       16      a 30-root row, then 15 roots in
                                          beat 0 and one in each later beat
Held picks               none             all gather rows are never busy
                                          at once
Error row margin         2 cycles 0       28 roots in the last beat of a
                                          15-beat word, 30 in the first beat
                                          of the next
Chien schedule           31 words 64      back-to-back 2-beat words
======================== ======== ======= ==================================

The sequences are kept in ``dv/tests/cases/forney_worst.words``, with the
queue and gather occupancy of every cycle and the write cycle of every row in
``forney_worst.expect``. The Chien unit test ``chien_forney_worst`` replays
them and compares the RTL with the expected file cycle by cycle, and the
Forney checker does the same at top level when given ``+forney_expect=``.
