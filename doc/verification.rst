Accordion-FEC verification
==========================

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
point, so ``acf_top.v``, which holds only instances and assignments, has none.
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
mem/acf_ram_1r1w.v          2 of 2         100   3 of 4         75
Total                       452 of 452     100   462 of 463     99.8
=========================== ============== ===== ============== =====

The one arm missed is the idle side of ``if (rd_en)`` in the flop version of
the RAM wrapper, so no flop-based RAM in these tests ever skipped a read. We
have not yet checked whether a shipped instance can.

All 42 runs passed: 18 unit tests, 13 top-level tests in the default build
and 11 in the reduced build. On a shared and heavily loaded machine the builds
took from under a minute (``acf_corrector``) to close to an hour (the top
level, in either build), so the figures were gathered with the target's own
build and run rules, called a few at a time, rather than with one ``make
coverage`` call.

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
