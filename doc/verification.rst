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

Formal proofs
-------------

``make formal`` runs SymbiYosys at SYM_W = 4, LANES = 4, T_MAX = 2 and
N_MAX = 15, where K_CHIEN is 27 and LATENCY is 43.

=============== ================================================ ==============
Run             Property                                         Result
=============== ================================================ ==============
solver prove    no engine loaded while busy, no queue overflow   proved by
                or underflow, in-order issue, one locator write  k-induction
                per iterated word before its Chien read          (depth 20)
solver cover    the covers of the solver harness                 all reached
rx order        one output word per input word in order, exact   bounded, 50
                correct-mode timing and status, cut words        cycles
                bit-exact and poisoned
rx detect       detect-only beat timing, data and status         bounded, 20
                                                                 cycles
=============== ================================================ ==============

The receive-path runs start words only in the first 10 cycles, use the
default code (``rx order``, with zero data and erasures) or a fixed
detect-only code (``rx detect``, free data and erasures), and start the
datapath flops at zero. Code switching is not covered formally. A run with
free legal codes reached 29 of 50 steps in 17 minutes and was left out.
Each property is also a concurrent assertion in
``dv/formal/acf_formal_sva.sv``, which the simulator runs in
``formal_sva``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn once with shuf
across the units, 15 in control logic and 15 in the datapath.
``make mutants`` applies each to a copy of the sources and runs the test the
table names. In the last run 25 were killed and 4 were proved equivalent by
eqy (``dv/mutants/equiv``).

Most of a row's time used to go to its test's vector generator, not to the
simulation. The chien generator, for example, takes about 65 CPU seconds,
while the simulation of a mutant takes about 4. The vectors depend only on
the seed and the generator's words, so the runner now generates them once,
in the run on the unchanged sources, and every row of that test reads them
(``VECTOR_DIR``). Each row still runs its own test at its own seed, so no
verdict changes. ``results.tsv`` gives the build and run seconds of every
row. One row (m17, the default of the Forney push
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
acf_forney.v                73 of 73       100   33 of 33       100
acf_ingress.v               58 of 58       100   82 of 82       100
acf_reg_counter.v           3 of 3         100   4 of 4         100
acf_regs.v                  35 of 35       100   53 of 53       100
acf_ribm.v                  36 of 36       100   30 of 30       100
acf_solver.v                12 of 12       100   27 of 28       96
acf_syndrome.v              12 of 12       100   18 of 18       100
include/acf_gf.vh           9 of 9         100   4 of 4         100
mem/acf_ram_1r1w.v          2 of 2         100   4 of 4         100
Total                       452 of 452     100   462 of 463     99.8
=========================== ============== ===== ============== =====

The idle side of ``if (rd_en)`` in the flop version of the RAM wrapper is
reached only by ``formal_sva``, whose small field makes the solver queue a
flop RAM. In both shipped builds the only flop RAM is the Chien schedule,
which reads every cycle.

All 45 runs passed in the last ``make ci``. Lines are covered in full, and
463 branch arms less one. The missed arm is the ``ERASURE_EN == 0`` side of
the ``?:`` that selects the erasure count in ``acf_solver.v``. Only the
top-level build without erasures reaches it, and its tests now run in the
simulator.

Cover points
~~~~~~~~~~~~

The checkers hold eleven cover properties and no covergroups. Every one was
hit in the runs above.

====================== =================================== ======
Checker                Cover property                      Hits
====================== =================================== ======
``acf_corrector_chk``  ``c_detect_after_correct``          22
``acf_corrector_chk``  ``c_detect_status_back_to_back``    111
``acf_encoder_chk``    ``c_cut_word``                      2088
``acf_encoder_chk``    ``c_back_to_back``                  2278
``acf_ingress_chk``    ``c_cut``                           3535
``acf_ingress_chk``    ``c_f_saturated``                   905
``acf_ingress_chk``    ``c_stray``                         351
``acf_regs_chk``       ``c_take_with_write``               92
``acf_regs_chk``       ``c_error_response``                135
``acf_syndrome_chk``   ``c_zero_record``                   8225
``acf_syndrome_chk``   ``c_back_to_back``                  39904
====================== =================================== ======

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
top-level builds and the two model tests. A test that fails in either
target fails CI, with the same closing-line rule and the same assertions.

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

The table gives each step's wall time and CPU time (user and system). The
earlier flow was measured one step at a time on the 8-core machine, loaded
by other work, with ``JOBS=4`` (lint, elaboration and formal ran one job at
a time, and mutants and test with ``JOBS=2``). Its coverage step was stopped
before the end and is not given. The current flow was measured in one
``make ci`` pinned to two cores (``taskset -c 0,1``, ``JOBS=2``) on the same
loaded machine, so its wall times are longer than a quiet machine would
give.

=============== ===================== =====================
Step            Earlier flow          Current flow, 2 cores
                (wall, CPU)           (wall, CPU)
=============== ===================== =====================
``lint``        201 s, 161 s          111 s, 109 s
``elab``        14 s, 12 s            6 s, 6 s
``mutants``     974 s, 1,438 s        645 s, 1,035 s
``formal``      2,939 s, 1,255 s      780 s, 946 s
``coverage``    not measured          1,693 s, 3,318 s
``test``        1,080 s, 1,205 s      (not in CI)
``test-rest``   (did not exist)       100 s, 199 s
Total                                 3,338 s, 5,618 s
=============== ===================== =====================

The two-core run took 56 minutes, not the 30 we aim at. Its 94 CPU minutes
would take 47 minutes on two free cores, so the load explains only part of
the gap. The time goes to four things that no step can share:

* The Verilator models take about 28 CPU minutes, 15 of them for the top
  level and about 50 seconds for each of 16 unit models.
* The vector generators take about 11 CPU minutes. The chien generator
  alone takes about 65 CPU seconds a run and runs five times, and the model
  cross-check's takes about 90, most of it in field arithmetic in Python.
  A simulation takes 1 to 134 seconds.
* The four equivalence proofs of ``make mutants`` take 85 to 483 seconds
  each, about two thirds of the step. The 26 simulated rows take 1 to 16
  seconds each.
* The formal proofs take 16 CPU minutes, and ``rx-detect`` alone about 9,
  so the step cannot end sooner on any number of cores. The runs start with
  the longest, which the measured run did not yet do.

