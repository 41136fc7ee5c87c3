Accordion-FEC verification
==========================

Accordion-FEC is verified at three levels. Each hard unit has a testbench of
its own with an independent model, the top level runs a class-based
constrained-random testbench against a transaction-level reference model,
and small-field proofs cover ordering and solver occupancy. Every test runs
in the simulator from ``make test``, and most also run in Verilator for
coverage, always with the bound checkers' assertions on. CI runs each test
once (see "Continuous integration").

Reference model
---------------

The model (``dv/model``) decodes with the Euclidean algorithm and true field
inversion, searches roots over the valid positions only, and corrects a word
only when the result is a codeword within the radius ``2e + f <= 2*limit``.
It is cross-checked against galois's ReedSolomon and reedsolo on vectors
generated at test time from fixed seeds (``model_xcheck``), which include
errors, erasures and words beyond capacity. Beyond capacity, small-field
words get their expected verdict from an exhaustive search, so there the
check does not rely on the libraries.

Top-level testbench
-------------------

``dv/tb`` holds the environment: a channel model (random symbols, bursts,
dead lanes and erasure marking), drivers for the receive, transmit and APB
ports, monitors and a scoreboard. The scoreboard checks every output beat
(data, poison, SOC and cycle) and every status field against the model, one
output word per input word in order, and the registers and counters against
its own register model. The tests are in ``dv/tests`` and are selected with
``+TEST=``. The same tests run in three builds (default, four features
removed, FCR = 1) through ``dv/tb/files.f``, ``files_min.f`` and
``files_fcr1.f``.

The uncorrectable-rate test writes its counts to a file, and
``dv/scripts/uc2_rate_check.py`` compares them with the binomial tail from
SciPy. The regression list runs the script after the simulation, and the
test fails if a count lies outside three standard deviations.

Replayed word lists
~~~~~~~~~~~~~~~~~~~

The ``replay`` test (``+TEST=replay +words=FILE``) drives a list of words
through the receive port with the scoreboard as reference. Each line holds
one word, and ``#`` starts a comment::

   gap n t limit mode k [err=P,P,...] [era=Q,Q,...]

``gap`` is the number of idle cycles before the word's first beat, ``mode``
is ``correct`` or ``detect``, and ``k`` is the number of beats sent. A word
with fewer than ``ceil(n/LANES)`` beats is cut by the next word's SOC, so
the last line must be complete. Positions are symbol indices
``p = LANES*beat + lane`` below n. An ``err`` position gets a random non-zero
error value from the seed, and an ``era`` position is flagged as erased and
gets a random symbol, which may equal the one sent.

The test works out the SOC cycle of every word before it drives anything.
When the code changes from one line to the next, the RX_CODE write must
complete between the previous word's SOC and the cycle before this word's
SOC, and consecutive writes are at least 3 cycles apart. A list that asks
for a change the port cannot deliver in time fails with the line number and
the window it needed. Every word must then leave under the code of its
line, framed as listed, with every beat and status checked by the
scoreboard. The lists of the regression are in ``dv/tests/cases``.

Port-level cover points
~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/acf_tb_port_cover.sv`` sees only the top's ports. It keeps its own
copy of the code registers and of the receive framing, and it counts a word
as in flight from its SOC until its first output beat.

========================= ====================================================
Cover property            Scenario
========================= ====================================================
c_rx_code_change_full     a new receive code taken at an SOC while the oldest
                          word in flight started at least LATENCY - 10 cycles
                          earlier
c_tx_code_change_busy     the same for the transmit code, at least
                          ENC_LATENCY - 10 cycles
c_correct_to_detect       correct mode to detect-only, with the SOC at most 2
                          cycles after the previous word's last beat
c_detect_to_correct       the reverse switch, with the same spacing
c_erasures_over_limit     a complete word with 2*T_MAX + 1 erasures on its
                          non-pad lanes
c_pad_lane_erasure        an erasure flag on a pad lane of a word's last beat
c_reset_mid_word          reset asserted inside a word, with at least one more
                          word in flight
========================= ====================================================

The ``port_scenarios`` test reaches each point on purpose and fails if the
monitor did not count it, so a stimulus change that loses a case fails the
regression itself. In the default build the existing tests also reach every
point: ``uc3_switch`` the code change and both mode switches, ``uc5_encoder``
the transmit change, ``uc4_erasures`` and ``latency`` the 31 erasures, most
tests the pad-lane flags, and ``uc6_reset`` the reset.

Formal proofs
-------------

``make formal`` runs SymbiYosys at SYM_W = 4, LANES = 4, T_MAX = 2 and
N_MAX = 15 (FIELD_POLY 0x13), where K_CHIEN is 27 and LATENCY is 43. Every
run below is at that size. The receive-path harness
``dv/formal/acf_formal_rx.sv`` drives ``acf_rx`` as it ships, and its
environment is free: any legal code may be pending in any cycle and is taken
by the next SOC, correct and detect-only words mix, and gaps, cut words, stray
beats and erasures on any lane may come in any cycle. Only legal codes are
offered, because the register block rejects every other code. Flops without
reset start at any value. The harness follows one word, chosen freely at its
SOC, and matches output beats and statuses to input words by counting SOCs,
so a lost, duplicated or reordered word shows up as a wrong beat, field or
cycle of some followed word.

Some runs cut an internal interface, which then takes any value in any
cycle. The order runs cut the verdicts and error rows into the corrector,
because no ordering or timing property reads them. The data run cuts the
locators that the Chien unit reads, because poison, bit-exact passing and
the status fields hold for any locator. The error values stay real there,
because the status counts hold only for words with at most 2t changed
symbols. The algebra run keeps the whole receive path. A window run stops
the input after its first few cycles, so that every word of the window is
followed to its status. A free run has input in every cycle but a short
bound.

.. list-table::
   :header-rows: 1

   * - Property
     - Method
     - Result
     - Checker
   * - One output word per input word, in order, each with exactly the beats of its input word
     - bounded, 52 cycles with input in cycles 1 to 4 (two whole words or four SOCs), and 13 cycles with input in every cycle
     - passed
     - a_beat_in_order, a_correct_ended
   * - Correct-mode beat b at V + LATENCY + b, with no gap inside the word
     - bounded, 52 cycles with input in cycles 1 to 4
     - passed
     - a_correct_time, a_correct_due
   * - Detect-only beat at max(a_b + D_BYPASS, o_prev + 1)
     - bounded, 52 and 13 cycles as above
     - passed
     - a_detect_time, a_detect_due
   * - One status per word, in order, after its last beat, with the cut and detect flags of its word, and a correct-mode status 2 cycles after the last beat
     - bounded, 52 and 13 cycles as above
     - passed
     - a_status_after_word, a_status_kind, a_correct_status_time, a_correct_status_due
   * - Detect-only status no later than max(l, s_prev + 1), or max(c + D_BYPASS, l, s_prev + 1) for a word cut by an SOC in cycle c
     - bounded, 52 and 13 cycles as above
     - passed
     - a_detect_status_due
   * - Passed words (cut, f > 2t, detect-only) leave bit-exact, poisoned in correct mode and clean in detect-only mode
     - bounded, 51 cycles with input in cycles 1 to 3 (one whole word or three SOCs)
     - passed
     - a_pass_data, a_pass_poison
   * - No partial correction: poison on every beat of a word or on none, poisoned beats bit-exact, pad lanes unchanged, and the status flag, symbols, bits and erasures as the beats show
     - bounded, 51 cycles as above
     - passed
     - a_poison_whole, a_pass_data, a_pad_kept, a_status_correct, a_status_erasures
   * - A corrected word is a codeword within the radius, and the detect-only verdict matches the syndromes (``rx data_algebra``)
     - bounded, input in cycles 1 to 3
     - no result: the run did not get past cycle 7 in 18 CPU minutes
     - a_codeword, a_status_detect
   * - Solver: no engine loaded while busy, no queue overflow or underflow, in-order issue, one locator write per iterated word before its Chien read
     - k-induction, depth 20
     - proved
     - acf_solver_sva
   * - Solver covers
     - cover, 30 cycles
     - all reached
     - none

Depths are in cycles from reset. With input in cycles 1 to 4, every status
of the window is due by cycle 51, and with input in cycles 1 to 3 by cycle
50, so the window runs follow every word of their window to its status. The
free run sees detect-only words leave, but no correct-mode word, which needs
at least 45 cycles. Code switching is covered by every run.

Every property is also a concurrent assertion in
``dv/checkers/acf_rx_chk.sv``, which is bound into every ``acf_rx``. It runs
at the formal size in ``formal_sva`` and at full size in every top-level
test. The checker follows every word rather than one, and it also checks
the algebra row on every word. It costs no measurable time in
``top_uc1_random``: three runs took 57.4 s of CPU time on average without
it and 57.2 s with it, on a loaded machine where single runs spread by about
5%.

Induction did not close, and the receive-path rows are bounded. We tried
the order properties with the PDR engine on the cut model, which had not
converged after 13 CPU minutes, and by k-induction with 51 invariants
written as assertions: row occupancy against the read and write pointers,
every word the design knows (schedule, record pipeline or open word)
against its rows, the read time of every held row ordered along the buffer,
and the ingress against the port model. Those invariants held in simulation
of the harness on random traffic, but the induction step still failed at
depth 2 (a correct-mode row at the read head outside a burst) after 15 CPU
minutes, and closing it needs further invariants over the read stages, the
status walker and the followed word. The bounded run with input in every
cycle takes about three times longer for each cycle past cycle 11, which is
why the window runs carry the correct-mode rows.

On a loaded 8-core machine, ``make -j2 formal`` took 7.5 minutes of wall
time and 10.1 CPU minutes: 3.8 for the solver induction, 0.5 for the free
run, 1.7 for the order window run and 4.0 for the data window run. On two
idle cores that is about 5 to 6 minutes, because the three receive-path runs
share one of the two make jobs.

One run is left out of ``make formal`` and runs alone by name. ``rx
data_algebra`` adds the algebra row, which takes the solver through the
whole decoder and did not get past cycle 7 in 18 CPU minutes. The checker
covers the algebra row in simulation.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with shuf across the
units, half in control logic and half in the datapath. The codec's first
draw gave 30 rows. Two of them have left since then, m16, which did not
build, and m09, whose line changed with the detect-only status change (it
was killed before it left), and later draws added m31 to m33, so the
codec's share now holds 31 rows. ``make mutants``
applies each to a copy of the sources and runs the test the table names.
26 rows are killed, 4 are proved equivalent and one is waived. m26 and m31
are proved by the equivalence checker from reset, m28 and m30 by eqy, which
stands in where the checker failed (``dv/mutants/README.rst``).

Most of a row's time used to go to its test's vector generator, not to the
simulation. The chien generator, for example, takes about 65 CPU seconds,
while the simulation of a mutant takes about 4. The vectors depend only on
the seed and the generator's words, so the runner now generates them once,
in the run on the unchanged sources, and every row of that test reads them
(``VECTOR_DIR``). Each row still runs its own test at its own seed, so no
verdict changes. ``results.tsv`` gives the build and run seconds of every
row. One row (m17, the default of the Forney push rotation) is waived,
because it is equivalent only while the Chien unit pushes at most LANES
entries, and that proof takes about 80 CPU minutes on the current RTL.

Coverage
--------

We measure line and branch coverage of the RTL in Verilator, because the
simulator counts none. ``make coverage`` builds each testbench with line and
user coverage (``--coverage-line --coverage-user``), runs the tests, merges
the data and prints a table per RTL file. The link layer is a block of its
own: its tests count for ``rtl/link`` alone and it has its own table and
cover points (see its verification page). The target fails when line or
branch coverage of the codec's RTL or of the link's is below 90%, when a run
fails, when an exclusion is wrong or when a cover point is never hit, unless
the exclusion file lists it as a known issue (``cover FILE LABEL``). The figures below are
from the runs listed under "Runs".

A line counts when Verilator places a coverage point on it, which it does for
statements in ``always`` blocks and functions. Continuous assignments carry no
point, so ``acf_top.v`` and ``acf_rx.v``, which hold only instances, have none.
Verilator has no separate branch option. Its line coverage already places one
point on each arm of a decision, and we count those arms as branches. A branch
is an arm of an ``if`` or ``case`` statement (a ``default`` arm included) or
one side of a ``?:`` in procedural code. We merge the points by source
position and drop the instance path, so a line reached in a unit testbench
counts for the top level as well, and code that only one build elaborates is
measured in that build. Testbench, checker and model files are left out of the
figures.

Runs
~~~~

The regression list is the only list of runs. Every test on it runs here
with its own seed, words and vectors, except the tests of three file lists,
which run in the simulator only:

* ``dv/tb/files_min.f`` and ``dv/tb/files_fcr1.f``, the reduced and FCR = 1
  builds of the top level. Each would need a Verilator model of its own, and
  the model of the default top level is about 150 MB of C++ that took 15 CPU
  minutes to build. The 18 tests of these two builds take about 4 CPU
  minutes in the simulator, and the unit tests of the same builds
  (``ingress_min``, ``corrector_min``, ``regs_min``, ``encoder_min``,
  ``syndrome_fcr1``, ``encoder_fcr1`` and ``chien_fcr1``) run here.
* ``dv/model/files.f``, the reference model, which holds no RTL.

A test's file list, top and ``+define+`` words (which go to the compiler
here) select its model, and every test of that model shares one build. A
new line of the regression list is picked up without a change to the
Makefile. A test whose line starts a module from a random state
(``init=``) starts the whole model from random values here
(``+verilator+rand+reset+2``), because Verilator cannot randomize one module
alone. A run passes as in the regression, with exit status 0, a closing line
that shows at least one check passed and none failed, and the line's check
script, and a failed run fails the target.

Verilator writes each model's C++ and make file, and our make runs that make
file, so the compile shares the job count of the whole run. The fast code is
compiled at ``-O1`` and the start-up code without optimization. Verilator's
runtime objects are the same for every model, so the first model compiles
them and the others copy them in, which saves about half a CPU minute a
model.

The targets can be called one at a time:

========================= ==================================================
Target                    Effect
========================= ==================================================
``make coverage``         Builds, runs and reports, and fails as above
``make coverage-runs``    Builds the models and runs the tests, with one
                          result line each in ``build/coverage/run``
``make coverage-report``  Merges the data and prints the tables
========================= ==================================================

The report goes to ``build/coverage/report``. It contains ``summary.txt``
(the tables), ``missed.txt`` (every line and arm not reached, as
``file:line``) and ``annotated/``, a copy of each source with the count of
every point beside it.

Exclusions
~~~~~~~~~~

``lint/coverage_exclude.txt`` lists the code that no shipped build can run.
Each entry gives a whole function or the exact text of a line, under a
comment with its reason. So far it names only functions that are called at
elaboration to size the design or fill constant tables. An entry that
matches nothing fails the target, and so does excluded code that runs in any
test, so an exclusion cannot hide live code.

Results
~~~~~~~

=========================== ============== ===== ============== =====
RTL file                    Lines          %     Branches       %
=========================== ============== ===== ============== =====
acf_chien.v                 38 of 38       100   34 of 34       100
acf_compact.v               33 of 33       100   9 of 9         100
acf_corrector.v             54 of 54       100   76 of 76       100
acf_enc_frame.v             41 of 41       100   40 of 40       100
acf_enc_out.v               18 of 18       100   28 of 28       100
acf_enc_parity.v            28 of 28       100   20 of 20       100
acf_forney.v                74 of 74       100   33 of 33       100
acf_ingress.v               58 of 58       100   82 of 82       100
acf_reg_counter.v           3 of 3         100   4 of 4         100
acf_regs.v                  35 of 35       100   53 of 53       100
acf_ribm.v                  36 of 36       100   30 of 30       100
acf_solver.v                12 of 12       100   27 of 28       96.4
acf_syndrome.v              12 of 12       100   18 of 18       100
include/acf_gf.vh           9 of 9         100   4 of 4         100
mem/acf_ram_1r1w.v          2 of 2         100   4 of 4         100
Total                       453 of 453     100   462 of 463     99.8
=========================== ============== ===== ============== =====

The idle side of ``if (rd_en)`` in the flop version of the RAM wrapper is
reached only by ``formal_sva``, whose small field makes the solver queue a
flop RAM. In both shipped builds the only flop RAM is the Chien schedule,
which reads every cycle.

All 51 runs passed in the final ``make ci``. Lines are covered in full, and
463 branch arms less one. The missed arm is the ``ERASURE_EN == 0`` side of
the ``?:`` that selects the erasure count in ``acf_solver.v``. Only the
top-level build without erasures reaches it, and its tests now run in the
simulator.

Cover points
~~~~~~~~~~~~

The checkers and the port monitor hold the cover properties below, and
``make coverage`` fails when one is never hit. The first group covers the
mechanisms that are hardest to reach, at full size.

============================================== ========================== ==================================
Mechanism                                      Cover property             Reached by
============================================== ========================== ==================================
both solver engines done in one cycle          ``acf_solver_chk``         ``solver_worst``,
                                               ``c_both_done``            ``top_review_queue``
solver input queue at 8 or more                ``acf_solver_chk``         ``solver_worst`` (13),
                                               ``c_queue_half``           ``top_review_queue`` (10)
Forney queue at 48 or more                     ``acf_forney_chk``         ``chien_forney_worst``,
                                               ``c_queue_48``             ``chien_backlog``
Forney gather rows at 15 of 16                 ``acf_forney_chk``         ``chien_forney_worst``
                                               ``c_gather_15``
receive code change at SOC, pipeline full      ``c_rx_code_change_full``  ``top_uc3_switch``,
                                                                          ``top_port_scenarios``
transmit code change at SOC, encoder busy      ``c_tx_code_change_busy``  ``top_uc5_encoder``,
                                                                          ``top_port_scenarios``
correct to detect-only switch under traffic    ``c_correct_to_detect``    ``top_uc3_switch``,
                                                                          ``top_port_scenarios``
detect-only to correct switch under traffic    ``c_detect_to_correct``    ``top_uc3_switch``,
                                                                          ``top_port_scenarios``
31 erasures                                    ``c_erasures_over_limit``  ``top_uc4_erasures``,
                                                                          ``top_port_scenarios``
erasure flag on a pad lane                     ``c_pad_lane_erasure``     most top-level tests
reset in mid-word                              ``c_reset_mid_word``       ``top_uc6_reset``,
                                                                          ``top_port_scenarios``
============================================== ========================== ==================================

The Forney pick stopped by full gather rows is not a cover point. With
sixteen gather rows no legal input can stop a pick, which the timing search
shows, so a cover point there could never be hit. The Forney checker instead
asserts in every test that no pick is stopped (``a_pick_not_held``). The
port monitor (``dv/tb/acf_tb_port_cover.sv``) sees only the top's ports,
and ``top_port_scenarios`` counts each of its scenarios and fails when one
never happens.

Hits in the final coverage run:

===================== ================================== ======
Checker or monitor    Cover property                     Hits
===================== ================================== ======
``acf_corrector_chk`` ``c_detect_after_correct``         22
``acf_corrector_chk`` ``c_detect_status_back_to_back``   129
``acf_corrector_chk`` ``c_detect_status_with_last_beat`` 1588
``acf_corrector_chk`` ``c_cut_detect_status_at_bound``   156
``acf_encoder_chk``   ``c_cut_word``                     2087
``acf_encoder_chk``   ``c_back_to_back``                 2255
``acf_forney_chk``    ``c_queue_48``                     23
``acf_forney_chk``    ``c_gather_15``                    2
``acf_ingress_chk``   ``c_cut``                          3569
``acf_ingress_chk``   ``c_f_saturated``                  909
``acf_ingress_chk``   ``c_stray``                        361
``acf_regs_chk``      ``c_take_with_write``              120
``acf_regs_chk``      ``c_error_response``               135
``acf_solver_chk``    ``c_both_done``                    117
``acf_solver_chk``    ``c_queue_half``                   120
``acf_syndrome_chk``  ``c_zero_record``                  3891
``acf_syndrome_chk``  ``c_back_to_back``                 13953
``acf_tb_port_cover`` ``c_rx_code_change_full``          1581
``acf_tb_port_cover`` ``c_tx_code_change_busy``          508
``acf_tb_port_cover`` ``c_correct_to_detect``            100
``acf_tb_port_cover`` ``c_detect_to_correct``            97
``acf_tb_port_cover`` ``c_erasures_over_limit``          26
``acf_tb_port_cover`` ``c_pad_lane_erasure``             3836
``acf_tb_port_cover`` ``c_reset_mid_word``               15
===================== ================================== ======

Continuous integration
----------------------

``make ci`` runs ``lint``, ``elab``, ``mutants``, ``formal``, ``coverage`` and
``test-rest`` one after the other, each with ``JOBS`` jobs (the number of
cores by default), and prints the wall and CPU time of each step. Targets
named in ``CI_TIMING`` run last. A failed step does not stop the later ones,
but it fails the run.

One run per test
~~~~~~~~~~~~~~~~

CI runs every line of the regression list exactly once. ``make coverage``
runs the unit tests, ``formal_sva`` and the default build's top-level tests
in Verilator, and their verdicts there are the test results. ``make
test-rest`` runs the rest in the simulator: the reduced and FCR = 1
top-level builds, the two model tests, the reset test from X and the three
longest top-level tests of the default build (``top_uc1_random``,
``top_uc2_rate`` and ``top_uc5_encoder``), which take 550, 145 and 190 CPU
seconds in Verilator and about a quarter to a third of that in the
simulator. The other tests reach everything those three cover. The link
layer's tests (``link_*``, see its own verification page) run in Verilator
too, except the codec loopback, whose model holds both codecs and which
runs in the simulator. A test that
fails in either target fails CI, with the same closing-line rule and the
same assertions, and ``make ci`` ends with one closing line over every test.

We measured both runners before choosing. Only Verilator counts coverage,
so every test whose coverage we want must run there, and running it in the
simulator as well would only add time. The 26 tests of the default build
took 870 CPU seconds in Verilator and 385 in the simulator. The ratio
depends on the test (3.4 against 10.2 seconds for ``top_latency``, 134
against 33 for ``top_uc2_rate``, whose model work dominates). A Verilator
model of the top level is about 150 MB of C++ and takes about 15 CPU minutes
to build, while the 18 tests of the reduced and FCR = 1 builds take about 4
CPU minutes in the simulator, so those two builds have no model. Their RTL
is measured through the unit tests of the same builds, with one exception
given under "Results".

Two things are only checked by ``make test``, which runs the whole list in
the simulator. The simulator models four states, so an unknown value that
reaches a checked signal fails there, and it starts the one module named by
``init=`` from random values, where Verilator starts the whole model from
random values. The mutant runner runs each named unit test in the simulator
on the unchanged sources as part of ``make mutants``.

Times
~~~~~

The table gives each step's wall time and CPU time (user and system) of
``make ci`` on the released sources, pinned to two cores of an otherwise
idle machine (``taskset -c 0,1``, so ``JOBS`` is 2), and of ``.ci/run`` on
eight cores one commit earlier, before the three longest top-level tests
moved to the simulator. During the first five minutes of the eight-core run
two layouts of ``make pnr`` were running on the same machine.

=============== ===================== =====================
Step            8 cores, ``.ci/run``  2 cores, ``make ci``
                (wall, CPU)           (wall, CPU)
=============== ===================== =====================
``lint``        63 s, 114 s           81 s, 129 s
``elab``        4 s, 7 s              6 s, 9 s
``mutants``     228 s, 1,272 s        562 s, 1,117 s
``formal``      183 s, 488 s          247 s, 444 s
``coverage``    908 s, 3,827 s        1,333 s, 2,642 s
``test-rest``   123 s, 510 s          200 s, 398 s
``timing``      32 s, 45 s            23 s, 31 s
Total           25.8 min, 104 min     40.9 min, 80 min
=============== ===================== =====================

With the link layer, its coverage and its proofs, ``.ci/run`` in a fresh
clone with an empty HOME on eight cores took 26.2 minutes and 151 CPU
minutes: ``lint`` 58 s, ``elab`` 5 s, ``mutants`` 380 s (61 rows),
``formal`` 388 s (14 runs, of which the link's progress run is the
longest), ``coverage`` 582 s (now with the link's tests and their Verilator
models), ``test-rest`` 124 s and ``timing`` 30 s. The machine was otherwise
idle. An earlier run of the link layer without its coverage and proofs took
20.7 minutes. The two-core run was not repeated with the link layer.

With the lane block's lint, elaboration, tests and mutants, ``.ci/run`` in
a fresh clone with an empty HOME on eight cores took 26.8 minutes and 139
CPU minutes: ``lint`` 71 s, ``elab`` 4 s, ``mutants`` 289 s (all 92 rows,
nine of them proved by the equivalence checker, two by eqy and three by
SymbiYosys harnesses), ``formal`` 379 s, ``coverage`` 523 s, ``test-rest``
282 s and ``timing`` 29 s; 248 passed and 0 failed. During its first part
another proof ran beside it on up to four cores. The run before, with two
rows skipped and the codec's proofs all in eqy, took 36.5 minutes on eight
otherwise idle cores (``mutants`` 525 s).

The two-core run misses the half hour that CI aims at by about 11 minutes.
Moving the three longest top-level tests to the simulator took 15 minutes
off the first two-core measurement of this flow (56 minutes on a loaded
machine). The rest of the time goes to work that no step can share:

* The Verilator models take about 28 CPU minutes, 15 of them for the top
  level and about 50 seconds for each of 16 unit models.
* The vector generators take about 11 CPU minutes. The chien generator
  alone takes about 65 CPU seconds a run, and the model cross-check's about
  90, most of it in field arithmetic in Python.
* The equivalence proofs of ``make mutants`` took 85 to 483 seconds each
  when all four codec rows ran in eqy, about two thirds of that step. Two of
  them now run in the equivalence checker in about 40 seconds each.
* The formal runs take about 7 CPU minutes, and the longest two (the data
  window run and the solver induction) about 4 each.

Gate-level checks
-----------------

Two release checks run on the synthesized netlist of the default build,
outside the per-landing CI. The simulator reads the netlist with the
platform's ASAP7 cell models and the register-file model of ``dv/models``,
with timing paths and checks off, so every cell switches in zero time. No
initial value is set anywhere, so every flop and every macro output starts
at X. ``dv/gate/acf_top_gate.sv`` stands in for ``acf_top`` and instantiates
the netlist, so the testbenches run unchanged. It stops at time zero when it
is given parameters other than the default build's. The bound checkers are
left out of the gate-level file lists, because the units they bind to do not
exist in a flat netlist.

======================= ====================================================
Target                  Effect
======================= ====================================================
``make gate-sim``       ``uc1_random`` on the netlist, 2,000 words by default
                        (``GATE_WORDS``), seed 1 (``GATE_SEED``)
``make gate-reset-x``   the reset test below on the netlist
``make gate``           both, one after the other
======================= ====================================================

Each target synthesizes first when ``build/synth/acf_top`` holds no netlist
or one older than the RTL. Another netlist can be given as ``GATE_NETLIST``,
and it is then taken as it is. A missing netlist or cell model fails the
target, and so does a cell without a model, which the simulator cannot
elaborate. A run passes as a test of the regression does, with exit status
0 and a closing line that shows at least one check passed and none failed.
In ``gate-sim`` the expected values come from the reference model through
the scoreboard, exactly as in the RTL runs.

Reset from an unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gate/tb_reset_x.sv`` starts the design from X and checks nine control
outputs: ``rx_out_valid``, ``rx_out_soc``, ``rx_out_poison``,
``rx_sts_valid``, ``pready``, ``pslverr``, ``tx_out_valid``, ``tx_out_soc``
and ``tx_out_cut``. They are sampled at every falling clock edge and must
never be X or Z. During reset and up to the end of the first cycle after it
they must be low, and so must every other output (``rx_out_data``, the
status fields, ``tx_out_data`` and ``prdata``), as the interface
specification's "Reset" section requires.

=============================== ============================================
Phase                           Stimulus
=============================== ============================================
Before reset, 6 cycles          reset X, then high, all inputs X, no check
Reset, 9 cycles                 all inputs X for 8 cycles, then idle. Reset
                                is asserted between clock edges and checked
                                at once.
Idle, 300 cycles                no valid beat or APB access
Traffic                         20 receive and 20 transmit words with APB
                                accesses, then 132 cycles to drain
Reset under traffic             reset as above, 129 cycles into the next 20
                                words, then 100 idle cycles, 10 words and
                                the drain
=============================== ============================================

Idle inputs are known, except for those that the specification or APB leave
free. ``rx_in_soc`` and ``tx_in_soc`` are X while their valid is low,
``pprot`` is always X, and the APB request fields are X while ``psel`` is
low. The receive words use RS(544,514) and come in five kinds, in turn: a
clean zero codeword, one with 1 to 15 symbol errors, one with erasures and
errors within the radius, random data (uncorrectable) and a cut word, some
of them with gaps. Every fourth transmit word is cut. The APB accesses read
ID, FEATURES, STATUS and two counters, read an unmapped address (which
returns ``pslverr``) and write the default code to both code registers and
an illegal code to ``RX_CODE``. Every one of the nine outputs must go high
at least once in each traffic phase, so the test also fails when the traffic
never reaches an output.

The same test runs on the RTL in the regression (``reset_x``), where it takes
about 6 s. Coverage leaves it out, because Verilator has two states and
shows no X.

To see the checks fail, we made one change each in copies of the netlist
and ran the targets on them with ``GATE_NETLIST``. Every run failed.

================================ ================ ============================
Change in the netlist copy       Target           Outcome
================================ ================ ============================
reset of the corrector's         ``gate-reset-x`` clean through reset and the
``rd_ptr[0]`` removed                             idle phase, while every row
                                                  of the delay buffer was
                                                  empty. X on
                                                  ``rx_out_valid``,
                                                  ``rx_out_soc`` and
                                                  ``rx_out_poison`` from
                                                  cycle 306 after reset, a
                                                  few cycles after the first
                                                  receive word began. 956 of
                                                  1,475 samples failed.
reset of the register block's    ``gate-reset-x`` ``pready`` X from the
``apb_ready_q`` removed                           assertion of reset to the
                                                  first clock edge, 2
                                                  samples failed
reset of the corrector's         ``gate-reset-x`` output data not low from
``out_data_q[0]`` removed                         the assertion of the first
                                                  reset to the first cycle
                                                  after it, 12 samples failed
inverter on ``rx_out_data[5]``   ``gate-sim``,    all 200 words failed
changed to a buffer              200 words
================================ ================ ============================

Results
~~~~~~~

The runs below used the netlist of ``make synth`` (365,085 cells, 35,663
registers, 59,611 um2), which took 196 s on 4 threads with its timing runs.
Run times are wall-clock on 2 simulation threads and include compilation.
They were taken on a shared machine under heavy load and varied by about a
fifth between runs.

=========================== ======================== ==================== ========
Check                       Target                   Result               Time
=========================== ======================== ==================== ========
uc1_random, 2,000 words     ``make gate-sim``        2,000 words passed,  98 s
                                                     latency 95 cycles
                                                     on every word
Reset from X, netlist       ``make gate-reset-x``    1,475 samples (20 in 30 s
                                                     reset, 400 idle,
                                                     1,055 with traffic),
                                                     none X or high when
                                                     it must be low
Reset from X, RTL           ``make test-reset_x``    the same 1,475       6 s
                                                     samples, all clean
=========================== ======================== ==================== ========

Seeds 2 and 3 of the reset test passed as well, on the netlist and on the
RTL, with 1,418 and 1,440 samples.
