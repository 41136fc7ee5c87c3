Accordion-FEC synthesis and timing
==================================

The design is synthesized flat for ASAP7 (RVT cells, slow corner) against one
360 MHz clock and then timed at the slow (SS) and fast (FF) corners. The
constraints in ``syn/acf_top.sdc`` set a period of 2,777 ps with 50 ps of
setup uncertainty, input and output delays of 20% of the period, and a false
path from ``rst_n``, whose buffer tree only exists after layout. The
register-file macro has a single timing view, which serves at both corners.
Clocks are ideal in every figure here but those of the trial layout.

Running it
----------

``make synth`` synthesizes the default build and times the netlist with pin
loads only. ``SYN_TOP`` names a unit instead of the top, ``SYN_FLIST`` picks
the other build, and ``SYN_PLACE=1`` places the netlist and repairs it before
timing (see below). Both builds write to ``build/synth/acf_top``, so we give
the reduced build a ``BUILD`` folder of its own.

=================== =========================================================
Figure              Command
=================== =========================================================
Unit, no wires      ``make synth SYN_TOP=acf_ingress``
Unit, placed        ``make synth SYN_TOP=acf_ingress SYN_PLACE=1``
Default build       ``make synth``, then again with ``SYN_PLACE=1``
Reduced build       ``make synth SYN_FLIST=rtl/acf_min.f BUILD=build/min``,
                    then again with ``SYN_PLACE=1``
=================== =========================================================

A unit takes seconds without placement and up to a minute with it. The
default build takes one to four minutes to synthesize on 8 threads,
depending on the load of the machine, and about five more to place and time.

Which slack we quote
--------------------

Synthesis leaves high-fanout nets on weak drivers, because layout buffers
them anyway, and so a timing run of the bare netlist swings with the wire
model. Take the corrector's path from ``rd_ptr`` to ``row_full`` in the full
top. Two nets on it, the read address and the read enable of the corrector's
ten register-file macros, carry about 55 fF of pin load each on
single-strength cells. The same netlist gives:

================================================ ===========
Timing of the path                               Setup slack
================================================ ===========
Synthesis report (wires estimated from area)     -263 ps
Timer, pin loads only (``make synth``)           +328 ps
Placed, slew and fanout repaired                 +600 ps
Placed, setup repaired (``SYN_PLACE=1``)         +877 ps
================================================ ===========

The first two differ by wire load alone. Without wires the synthesis report
gives +332 ps, within a few picoseconds of the timer, and both use ideal
clocks, the same reset exception and the same macro timing. About 7 fF of
wire on each of the two nets slows its driver from about 365 ps to 413 ps,
and the edges that result (over 800 ps, where the macro pins allow 227 ps)
slow the next gates as well. Layout does not keep such drivers. After placement
the slew repair buffers them, and the path gains 863 ps over the synthesis
report.

So we quote the timer's figure after placement and setup repair
(``SYN_PLACE=1``) as the design's timing before layout, and the figure with
pin loads only as the quick check of ``make synth``. Synthesis's own path
report still shows the shape of a path, but its slack is not quoted. The
release figure will come from the routed layout.

To see how far the placed figure is from a layout, we took the corrector
alone through the stock layout flow once, outside make, with the same
constraints. With a real clock tree and extracted wires it met setup by
1,332 ps at the slow corner and hold by 19 ps at the fast corner, and the
``rd_ptr`` path met setup by 1,390 ps. The placed figure for the unit was
+709 ps, so on this unit it errs on the safe side. The route still had
spacing violations, so these layout figures only show the trend.

Units
-----

Each unit is synthesized alone with its default parameters and the top's
constraints, so its ports carry the 20% input and output delays. The area
includes the register-file macros.

=============== ======= ========= ====== ======== ====== ======== ======
Unit            Cells   Registers Area   Setup,   Setup, Hold,    Hold,
                                  (um2)  no wires placed no wires placed
=============== ======= ========= ====== ======== ====== ======== ======
acf_ingress     8,650   1,538     1,167  +548     +495   +28.6    +31.5
acf_compact     4,047   0         454    +257     +166   +80.8    +89.2
acf_syndrome    27,158  1,641     3,890  +550     +638   +29.7    +32.0
acf_ribm        25,109  1,554     3,152  +959     +1,278 +38.2    +39.0
acf_solver      56,734  4,458     12,752 +784     +735   -1.9     +5.4
acf_chien       84,384  6,796     11,506 +767     +1,012 +27.1    +29.2
acf_forney      51,050  6,717     6,817  +478     +683   +21.7    +22.4
acf_corrector   24,966  6,269     6,420  +513     +709   +12.8    +14.4
acf_encoder     94,763  7,079     14,905 +984     +644   +0.5     +9.4
acf_reg_counter 238     48        32     +292     +305   +40.8    +43.1
acf_regs        6,055   1,164     854    +656     +403   +36.4    +38.9
acf_ram_1r1w    2       0         275    +1,954   --     +12.8    --
=============== ======= ========= ====== ======== ====== ======== ======

Setup slack is at the slow corner and hold slack at the fast corner, in ps.
The compaction network has no clock, so it is timed port to port against a
virtual clock of the same period. The RAM wrapper alone is one macro, which
does not fit the square floorplan of the quick placement.

The worst setup path of each unit after placement:

=============== =============================================================
Unit            Worst setup path (placed)
=============== =============================================================
acf_ingress     ``in_valid_s1`` to ``wend_eras_s2[294]``
acf_compact     ``in_mask[15]`` to ``out_data[302]``
acf_syndrome    ``in_beat_data[187]`` to ``syn_hold_s1[62]``
acf_ribm        ``rbm_gamma_q[4]`` to ``rbm_theta_q[425]``
acf_solver      ``g_eng[0].u_ribm.rbm_done_q`` to ``slv_wr_data_s1[615]``
acf_chien       ``ev_lam_q[117]`` to ``cp_root_q[17]``
acf_forney      ``fq_rd_ptr_q[2]`` to ``gth_row_q[0][0]``
acf_corrector   ``syn_rec_desc[3]`` to ``sts_seq[6]``
acf_encoder     ``g_encoder.u_parity.chain_t[43]`` to ``g_encoder.u_parity.eval_value[233]``
acf_reg_counter ``inc_en`` to ``count_q[47]``
acf_regs        ``event_valid`` to ``u_cnt_corr_bits.count_q[47]``
=============== =============================================================

Full builds
-----------

========= ======= ========= ====== ======== ====== ======== ======
Build     Cells   Registers Area   Setup,   Setup, Hold,    Hold,
                            (um2)  no wires placed no wires placed
========= ======= ========= ====== ======== ====== ======== ======
Default   365,085 35,663    59,611 +328     +644   -2.5     -1.0
Reduced   237,903 22,430    38,974 +566     +463   -2.4     +1.0
========= ======= ========= ====== ======== ====== ======== ======

Without wires, the worst setup path of the default build is the corrector's
``rd_ptr`` to ``row_full`` path above, and that of the reduced build runs
from ``fq_rd_ptr_q`` to ``gth_row_q`` in the Forney unit. After placement
and setup repair both builds end on that Forney path.

Before setup repair, the default build misses by 118 ps from ``in_soc_s1``
to ``wend_eras_s2`` in ingress, where the start of a word selects the base
of the erasure list ahead of the compaction network. Setup repair closes it
with room to spare (+495 ps on the unit alone). It is still the deepest
logic in the design, and the first path to look at if the routed layout
misses.

Hold
----

Before the clock tree the only hold misses are at the write-data pins of the
register-file macros. The macro asks for 50 ps of hold at both corners,
while a flip-flop's clock-to-output at the fast corner is about 48 ps, so
flops that drive the pins directly miss by about 2 ps (-1.9 ps in the solver
and -2.5 ps in the default build without wires). The placed wires cover this
in every unit, and 1.0 ps remains in the default build, at the solver's
locator buffer. Layout repairs hold after the clock tree, so we make no
change in the RTL for it.

Not run
-------

The following were not run for these figures:

* routing of the full builds, and with it the release checks of routing,
  slack with a clock tree and extracted wires, equivalence of the routed
  netlist and the gate-level test,
* recovery and removal timing of ``rst_n``, which waits for its buffer tree,
* power,
* per-unit runs of the reduced build.
