Accordion-FEC verification
==========================

Accordion-FEC is verified at three levels. Each hard unit has a testbench of
its own with an independent model, the top level runs a class-based
constrained-random testbench against a transaction-level reference model,
and small-field proofs cover ordering and solver occupancy. Every test runs
in the simulator from ``make test`` and in Verilator for coverage, with the
bound checkers' assertions on.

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
   * - Detect-only status by the earlier rule (below)
     - bounded, 52 and 13 cycles as above
     - passed
     - a_detect_status_due (DETECT_STATUS_RULE 0)
   * - Detect-only status by the rule of the interface specification (``rx status_new``)
     - bounded, 52 cycles with input in cycles 1 to 4
     - fails in cycle 6 without the corrector's status change, passed with it
     - a_detect_status_due (DETECT_STATUS_RULE 1)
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

Two runs are left out of ``make formal`` and run alone by name. ``rx
status_new`` checks the detect-only status rule of the interface
specification (no later than ``max(l, s_prev + 1)``, or
``max(c + D_BYPASS, l, s_prev + 1)`` for a cut word), and the other runs
check the earlier, looser rule (4 cycles after the last beat, or 5 after
the cutting SOC), as does the checker while its ``DETECT_STATUS_RULE`` is 0.
The new rule holds only with the corrector that sends a detect-only status
with the word's last beat. ``rx data_algebra`` adds the algebra row, which
takes the solver through the whole decoder and did not get past cycle 7 in
18 CPU minutes. The checker covers the algebra row in simulation.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn once with shuf
across the units, 15 in control logic and 15 in the datapath.
``make mutants`` applies each to a copy of the sources and runs the test the
table names. In the last run 25 were killed and 4 were proved equivalent by
eqy (``dv/mutants/equiv``). One row (m17, the default of the Forney push
rotation) is waived, because it is equivalent only while the Chien unit
pushes at most LANES entries, and that proof takes about 47 CPU minutes. One
row drawn first did not build and was replaced by a later draw.

Coverage
--------

We measure line and branch coverage of the RTL in Verilator, because the
simulator counts none. ``make coverage`` builds each testbench with line and
user coverage (``--coverage-line --coverage-user``), runs the tests, merges
the data and prints a table per RTL file. The target fails when line or branch
coverage of the RTL as a whole is below 90%, when a run fails, when an
exclusion is wrong or when a cover point is never hit. The figures below are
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

Every test of the regression list that contains RTL runs once with its own
seed and words, and every top-level test runs in the default build and in the
build with the four features removed (seed 1). ``uc1_random`` runs 2,000 words
and ``uc2_rate`` 500 words per mean. The model tests contain no RTL and are
skipped, and so are the two erasure tests in the reduced build, where they
stop at once by design. A ``+define+`` word of the regression list is given to
the compiler, so that test has a build of its own. Runs start from the zero
state, not from the random state that some regression lines ask for. A run
passes as it does in the regression, with exit status 0 and a closing line
that shows at least one check passed and none failed.

The targets can be called one at a time:

========================= ==================================================
Target                    Effect
========================= ==================================================
``make coverage``         Builds, runs and reports, and fails as above
``make coverage-builds``  Builds each file list and top once
``make coverage-runs``    Runs every test and writes one result line each
``make coverage-report``  Merges the data and prints the tables
``make coverage-clean``   Removes ``build/coverage``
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
acf_forney.v                73 of 73       100   33 of 33       100
acf_ingress.v               58 of 58       100   82 of 82       100
acf_reg_counter.v           3 of 3         100   4 of 4         100
acf_regs.v                  35 of 35       100   53 of 53       100
acf_ribm.v                  36 of 36       100   30 of 30       100
acf_solver.v                12 of 12       100   28 of 28       100
acf_syndrome.v              12 of 12       100   18 of 18       100
include/acf_gf.vh           9 of 9         100   4 of 4         100
mem/acf_ram_1r1w.v          2 of 2         100   4 of 4         100
Total                       452 of 452     100   463 of 463     100
=========================== ============== ===== ============== =====

The idle side of ``if (rd_en)`` in the flop version of the RAM wrapper is
reached only by ``formal_sva``, whose small field makes the solver queue a
flop RAM. In both shipped builds the only flop RAM is the Chien schedule,
which reads every cycle.

All 74 runs passed in the last ``make ci``: every unit and top-level test of
the regression list except the two model tests, and the coverage section's
own list of top-level tests in the default and reduced builds. The builds
split Verilator's output into many small files and compile them at ``-O1``,
which brought a top-level build from close to an hour to about three minutes
on 8 cores.

Cover points
~~~~~~~~~~~~

The checkers hold eleven cover properties and no covergroups. Every one was
hit in the runs above.

====================== =================================== ======
Checker                Cover property                      Hits
====================== =================================== ======
``acf_corrector_chk``  ``c_detect_after_correct``          24
``acf_corrector_chk``  ``c_detect_status_back_to_back``    14
``acf_encoder_chk``    ``c_cut_word``                      2078
``acf_encoder_chk``    ``c_back_to_back``                  2261
``acf_ingress_chk``    ``c_cut``                           2879
``acf_ingress_chk``    ``c_f_saturated``                   904
``acf_ingress_chk``    ``c_stray``                         544
``acf_regs_chk``       ``c_take_with_write``               229
``acf_regs_chk``       ``c_error_response``                127
``acf_syndrome_chk``   ``c_zero_record``                   12696
``acf_syndrome_chk``   ``c_back_to_back``                  29795
====================== =================================== ======
