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
syndrome record (complete word)       E + SYN_DELAY (E + 4)
syndrome record (cut word)            E + 5 (the cutting SOC is at E + 1)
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
cycles of queueing under mixed codes and 2 cycles of locator buffer write and
read. LATENCY adds 4 cycles of Chien evaluation and compaction, 17 cycles of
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
last first beat when the word is complete.

Syndrome record consumers: the solver queues iterated words, the Chien unit
keeps the descriptor of iterated words in its own schedule, and the
corrector stores every descriptor in its word schedule with the zero flag.

Code switch: ``ing_code_take`` is asserted in the port cycle of the SOC beat
that takes the pending code, and ``ing_code_active`` follows one cycle later.
The register block clears its pending flag at the end of that cycle unless a
legal write completes in the same cycle, in which case the new code stays
pending. Ingress reads ``reg_rx_pend_*`` combinationally in the port cycle, so
they must come straight from flops.

Solver: issues queued words in order to a free engine (the lower engine when
both are free), runs exactly 2t iterations and writes the result into the
word's slot through one write port, the older word first when both engines
finish together. A record at cycle R that finds a free engine loads it in R
through a bypass, iterates in R+1 to R+2t, forms the verdict in R+2t+1 and
writes the slot in R+2t+2. A 17-beat word with no wait is written at V + 52,
and the worst mixed-code sequence found writes at V + 59. The locator buffer
read port (``chn_lb_rd_en``, ``chn_lb_rd_slot``) returns the entry and a
written flag one cycle later and clears the flag. A read and a write of one
slot in the same cycle return the old entry with the flag clear.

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
counted on the applied error rows. One status per word comes from an in-order
walker over the word schedule, which takes a word's record in the cycle it
arrives. The walker keeps a detect-only status from overtaking the status of
an earlier correct-mode word, which is due two cycles after that word's last
beat.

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
It runs in about 10 seconds. The worst cases are:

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
