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
release figures come from the routed layout of each unit (see Layout).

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
These unit figures are from the first landing and were not rerun. Since
then the Forney unit has grown to 70,624 cells, 9,364 registers and
9,649 um2 (+766 ps of setup slack without wires) with its sixteen gather
rows, the syndrome unit has lost one register and the corrector seven, and
the other units are unchanged.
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

========= ======= ========= ====== ======== ========
Build     Cells   Registers Area   Setup,   Hold,
                            (um2)  no wires no wires
========= ======= ========= ====== ======== ========
Default   380,805 38,300    62,103 +360     -2.4
Reduced   255,621 25,077    41,636 +580     -2.1
========= ======= ========= ====== ======== ========

These are the released RTL's figures from ``make synth`` and ``make synth
SYN_FLIST=rtl/acf_min.f``. The Forney unit's sixteen gather rows account
for most of the growth over the first landing (365,085 and 237,903 cells).
The placed figures (``SYN_PLACE=1``) were not rerun for the release, because
the routed layout of each unit below replaces them. The paragraph below
describes the first landing's placed run.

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
change in the RTL for it. The routed units bear this out (see Layout).

Layout
------

The release figures come from routed layouts. The default build has about
381,000 cells, far more than we lay out in one piece here, so every unit
is laid out alone at its default parameters: ``acf_ingress``,
``acf_syndrome``, ``acf_solver``, ``acf_chien``, ``acf_forney``,
``acf_corrector``, ``acf_encoder`` and ``acf_regs``. The compaction network
and the Berlekamp-Massey engines are laid out inside the units that hold
them, and ``acf_rx`` and ``acf_top`` only wire units together. We have not
tried a layout of the whole block.

``make pnr`` runs every layout of the decoder and the link layer and then
prints one table of all of them. ``make pnr-codec`` and ``make pnr-link``
run the layouts of one block, and ``make pnr-acf_solver`` (for example) runs
one unit. Units run one after the other unless make gets ``-j``, and
``PNR_CORES`` sets the threads of each layout (4 by default). Everything a
run writes stays in ``build/pnr/UNIT``.
Each unit goes through the same four steps, from one config
(``syn/pnr/config.mk``, with the unit named by ``PNR_UNIT``) and one SDC
(``syn/pnr/constraints.sdc``):

1. Synthesis with the layout constraints. Registers keep the polarity of
   the RTL, and the inner stages are kept as hints for equivalence.
2. The stock OpenROAD flow for ASAP7 (RVT cells) from that netlist. The core
   is floorplanned at 45% utilization, and the flow places, builds the clock
   tree, repairs hold and setup, routes, extracts the wires and merges the
   GDS. The flow's hook ``syn/pnr/signoff.tcl`` then writes the slack at
   each corner, the size and the routing figures.
3. Equivalence of the routed netlist to the RTL, with every register-file
   macro compared at its pins.
4. ``syn/pnr_report.py`` reads the hook's report and the router's violation
   report and prints the unit's table.

A unit fails when either corner has a negative setup or hold slack, when
the router leaves a violation or an unrouted net, when a report or one of
its sections is missing or unreadable, or when equivalence ends without a
proof (a time-out included). Timing is read at the slow corner WC (SS,
0.63 V, 100 C) and the fast corner BC (FF, 0.77 V, 25 C), with a propagated
clock and extracted parasitics. The macro has a single timing view, which
serves both corners.

Constraints
~~~~~~~~~~~

The layout SDC keeps the period, uncertainty and port delays of the
synthesis SDC. The only change is the reset. ``rst_n`` gets the same input
delays as the data inputs (555 ps late, 56 ps early), because the
integrator releases it synchronously to ``clk``. Layout buffers the net, so
its recovery and removal checks are now timed like any other path, and the
layout has no timing exception at all. In ``acf_regs``, for example, the
worst recovery path from ``rst_n`` through four buffers meets setup by
1,994 ps at WC.

Port delays refer to the ideal edge at the ``clk`` port, while the registers
see the edge after the clock tree. A unit alone therefore shows early paths
from its inputs straight into registers or macros, which hold repair pads
with buffers. In the solver, for example, erasure records go from the input
port to the write data of the input queue's macros. These buffers sit on
ports that are internal nets in the full block, so the cell counts below
run above those of synthesis.

Macro placement
~~~~~~~~~~~~~~~

All 210 signal pins of the register-file macro sit on one edge in M4. The
flow's macro placer packed the macros 2 um apart, with pins facing the back
of a neighbour, and the router could not reach them. The encoder's route
ended with 1,086 violations, and the solver's still had 1,958 after eight
iterations, when we stopped it. ``syn/pnr/macros.tcl`` therefore stacks the macros in columns
from the left edge of the core, every pin edge turned to the right, with a
channel of 20 um before the next column. Origins lie on the M4 track pitch,
so every pin lands on a track. The halo stays at 2 um.

Results
~~~~~~~

=============== ======= ====== ====== ===== ======== ====== === ======== =========== =====
Unit            Cells   Macros Area   Util. Setup,   Hold,  DRC Unrouted Equivalence Time
                               (um2)  (%)   WC       BC                              (s)
=============== ======= ====== ====== ===== ======== ====== === ======== =========== =====
acf_ingress     11,707  0      1,423  55.1  +594.6   +20.4  0   0        proved      102
acf_syndrome    36,961  0      4,648  53.7  +812.9   +24.0  0   0        proved      260
acf_solver      75,554  20     14,684 51.5  +986.1   +28.8  0   0        proved      271
acf_chien       101,716 0      12,879 50.4  +926.0   +26.2  0   0        proved      341
acf_forney      81,918  0      10,541 49.2  +1,395.1 +17.4  0   0        proved      271
acf_corrector   33,057  10     7,340  51.3  +1,308.9 +23.9  0   0        proved      113
acf_encoder     109,397 5      16,246 49.0  +794.2   +27.0  0   0        proved      466
acf_regs        6,448   0      910    48.6  +556.7   +33.2  0   0        proved      75
=============== ======= ====== ====== ===== ======== ====== === ======== =========== =====

Setup slack is the worst at the slow corner and hold slack the worst at the
fast corner, in ps, both over all paths, recovery and removal included.
Area is that of all cells but fillers, macros and taps included, and
utilization is that area over the core. Cells leave out taps and fillers.
The figures come from one run of ``make -j2 pnr PNR_CORES=3`` on the
released RTL, which took 20 minutes with two units at a time. Run times are
wall times of synthesis, layout and equivalence together, so they move with
the load of the machine.

Every unit meets both checks at both corners. The other two figures, hold
at WC and setup at BC, are at least +28.9 ps and +1,242 ps. The hold miss
that synthesis showed at the macros' write-data pins is gone after the
clock tree and hold repair. The worst hold slack at any macro input is
+26.9 ps in the corrector, +28.8 ps in the solver and +65.4 ps in the
encoder.

The worst setup path of each unit after routing, read from the layouts
made before the last changes to the syndrome unit, the Forney unit and the
corrector (their rows are marked). Those three units have more setup slack
in the release run than in that one.

=============== =============================================================
Unit            Worst setup path at WC (routed)
=============== =============================================================
acf_ingress     ``in_valid_s1`` to ``wend_eras_s2[296]``
acf_syndrome    ``in_beat_data[163]`` to ``syn_hold_s1[235]`` (earlier layout)
acf_solver      ``g_eng[1].u_ribm.rbm_done_q`` to ``slv_wr_data_s1[615]``
acf_chien       ``ing_ts_now[1]`` to ``chn_lb_rd_en`` (port to port)
acf_forney      ``fq_rd_ptr_q[4]`` to ``fq_count_q[6]`` (earlier layout)
acf_corrector   ``syn_rec_desc[4]`` to ``sts_seq[5]`` (earlier layout)
acf_encoder     ``tx_in_soc`` to ``enc_code_take`` (port to port)
acf_regs        ``event_valid`` to ``g_hist.g_bin[5].u_cnt_bin.count_q[47]``
=============== =============================================================

Ingress ends on the same ``wend_eras_s2`` registers that the placed figures
showed as the deepest logic of the design, and keeps +595 ps there after
routing. The two port-to-port paths are timed against the period less both port
delays and the uncertainty (1,616 ps).

Link layer
----------

The link layer is synthesized whole, with the same constraints, by ``make
synth SYN_TOP=acf_link`` (the file list ``rtl/acf_link.f`` follows from the
top's name), and placed by adding ``SYN_PLACE=1``.

=========== ======= ========= ====== ======== ======== ======== ========
Figure      Cells   Registers Area   Setup,   Hold,    Setup,   Hold,
                              (um2)  slow     slow     fast     fast
=========== ======= ========= ====== ======== ======== ======== ========
No wires    43,573  5,910     22,918 +42      +41      +1,454   +10
Placed      43,573  5,910     22,918 +420     +43      +1,612   +13
=========== ======= ========= ====== ======== ======== ======== ========

The area includes the 60 register-file macros of the two buffers (16,854
um2), so the logic takes about 6,000 um2. Without wires the worst path runs
from the transmit buffer's beat counter through the last-beat strobe and the
sequence increment to its ready register (+42 ps). It is buffered in
placement, and the placed netlist meets 360 MHz at both corners by 137 ps
before setup repair and by 420 ps after it, with no exception. The worst
placed paths start at the transmit buffer's base sequence number or the
receive order unit's registered peer ack and end in the scheduler's
selective queue. The scheduler applies the ack in advance, checks the peer's
request against the window that remains, and inserts it into the queue in
flit order, all in one cycle. A register between the ack and the request
check would be the first fix if a layout showed the path failing, and the
layouts below do not. The find-first over the 64 hole bits was split into
two stages in design, and no CRC matrix or receive-buffer read path is among
the worst.

Layout of the link layer
~~~~~~~~~~~~~~~~~~~~~~~~

The whole link layer at its default size is 43,573 cells, past the 40,000
that we lay out in one piece. ``make pnr-link`` therefore lays out each unit
alone at its default parameters (``acf_link_tx_buf``,
``acf_link_tx_sched``, ``acf_link_rx_check``, ``acf_link_rx_order`` and
``acf_link_regs``), and then the whole ``acf_link`` at a reduced size, so
that the paths between the units are placed, routed and timed as well. The
CRC matrices are laid out inside the scheduler and the receive check, which
hold them. Every layout uses the decoder's config and SDC and goes through
the same four steps (see Layout above).

The reduced block keeps ``LINE_W``, ``FLIT_BEATS``, ``SEQ_W`` and the CRC at
their defaults and sets ``TX_FLITS`` = 64 and ``RX_FLITS`` = 16, which meets
the range rule with 145 of 1,024 sequence numbers. We keep the transmit half
closer to its default than the receive half, because the peer ack meets the
scheduler's selective queue there, and at 64 flits the replay buffer has
four of its eight banks. Most of the logic is the 320-bit datapath and the
CRC matrices, which do not shrink with the windows, so the size moves little
with them. Synthesis for layout, which keeps registers in their RTL
polarity, gives 40,077 cells, just past the 40,000 that we lay out in one
piece, and plain synthesis gives 39,735. On the RTL of the first layouts,
32 and 16 flits gave 39,494 cells and 64 and 32 flits 40,689.

The parameters sit in the file list ``syn/pnr/acf_link_reduced.f``, which
reads ``rtl/acf_link.f`` and overrides the top's parameters. Synthesis and the
equivalence reference both read that list, so both sides of the check are
``acf_link`` at the same size. The layout is named ``acf_link_reduced`` in
``build/pnr`` and in the tables, and its top module stays ``acf_link``.

The two buffers go through the RAM wrapper onto ``fakeregfile_128x64``
macros, in banks of 128 rows.

===================== ================= ============ ============= ======
Layout                Buffer            Rows x bits  Banks x       Macros
                                                     columns
===================== ================= ============ ============= ======
``acf_link_tx_buf``   replay            1,024 x 320  8 x 5         40
``acf_link_rx_order`` receive           256 x 640    2 x 10        20
``acf_link_reduced``  replay            512 x 320    4 x 5         20
``acf_link_reduced``  receive           64 x 640     1 x 10        10
===================== ================= ============ ============= ======

``syn/pnr/macros.tcl`` stacks them in columns as for the decoder. The
columns need more core than 45% utilization gives where the macros are
nearly all of the area, so the config sets 22% for the transmit buffer (a
core of about 229 um a side, six macros to a column) and 26% for the
receive order unit. At 30% the receive order unit's core held only three
macros to a column and the macro placement stopped. The reduced block needs
36% for its 30 macros (a core of about 200 um a side, five macros to a
column). At 45% its core held four to a column, and the eight columns did
not fit.

The link layer's layouts repair hold with 20 ps in hand
(``HOLD_SLACK_MARGIN``). Without it the receive order unit met hold after
the last repair but came out of detailed routing at -15.3 ps at WC, from
the input port ``rxc_wr_valid`` through one AND gate to the write enable of
a receive-buffer macro. The port's early delay (56 ps) does not follow the
clock tree, whose latency at the macro is 169 ps at WC, so these paths are
short at the slow corner too. In the whole block the same pin is driven
from a register of the receive check behind the same clock tree.

Results
^^^^^^^

================== ======= ====== ====== ===== ======== ====== === ======== =========== =====
Layout             Cells   Macros Area   Util. Setup,   Hold,  DRC Unrouted Equivalence Time
                                  (um2)  (%)   WC       BC                              (s)
================== ======= ====== ====== ===== ======== ====== === ======== =========== =====
acf_link_tx_buf    11,837  40     12,664 24.1  +250.9   +12.6  0   0        proved      279
acf_link_tx_sched  20,056  0      2,730  50.9  +533.7   +24.0  0   0        proved      279
acf_link_rx_check  14,127  0      1,980  53.4  +1,442.6 +33.9  0   0        proved      261
acf_link_rx_order  16,996  20     7,602  30.1  +515.0   +27.3  0   0        proved      153
acf_link_regs      4,839   0      686    49.0  +817.2   +31.8  0   0        proved      64
acf_link_reduced   61,443  30     16,460 41.2  +481.8   +15.2  0   0        proved      916
================== ======= ====== ====== ===== ======== ====== === ======== =========== =====

The columns are those of the decoder's table, and every layout repaired
hold with the margin. Every row comes from one run of
``make -j3 pnr-link PNR_CORES=1 JOBS=1`` on the current RTL, which took 20
minutes with three layouts at a time, of which the reduced block alone took
15 minutes. An earlier run, before the last-beat strobe from the buffer to
the scheduler and the ID value of the registers, gave the receive check and
the receive order unit the same figures.

The cell counts are well above those of synthesis (2,214 for the transmit
buffer, 40,077 for the reduced block), because hold repair pads the paths
from input ports into macros and registers (see Constraints). The protocol
data ``tx_in_data`` reaches eight banks of replay-buffer macros straight
from its port in the transmit buffer, and four in the reduced block.

=================== ====== =================================================
Layout              Check  Worst path (routed)
=================== ====== =================================================
acf_link_tx_buf     setup  ``tx_in_valid`` to ``txb_ready_q`` (67 cells, 51
                           of them buffers)
acf_link_tx_buf     hold   ``tx_in_data[160]`` to a replay-buffer macro
acf_link_tx_sched   setup  ``txb_base_seq[0]`` to ``sch_queue_q[2][3]`` (41
                           cells)
acf_link_tx_sched   hold   ``sch_tok_seq_s1[6]`` to ``sch_tok_seq_s2[6]``
acf_link_rx_check   setup  ``rxc_data_s1[153]`` to ``rxc_crc_q[11]`` (14
                           cells)
acf_link_rx_check   hold   ``rxc_even_q[45]`` to ``rxc_wr_data_q[45]``
acf_link_rx_order   setup  ``cfg_init_holdoff[0]`` to
                           ``rxo_holdoff_count_q[16]`` (59 cells)
acf_link_rx_order   hold   ``rxc_wr_data[631]`` to a receive-buffer macro
acf_link_regs       setup  ``g_counter[14].count_q[0]`` to
                           ``g_counter[14].count_q[47]`` (50 cells)
acf_link_regs       hold   ``pwdata[6]`` to ``reg_req_timeout_q[6]``
acf_link_reduced    setup  ``paddr[7]`` to ``u_regs.apb_rdata_q[11]`` (50
                           cells, 43 of them buffers)
acf_link_reduced    hold   ``u_rx_check.rxc_wr_data_q[384]`` to a
                           receive-buffer macro
=================== ====== =================================================

The transmit buffer's worst path is the same as before, but it now runs
through the last-beat strobe, the sequence increment and the subtraction
that finds a full buffer, and hold repair has put 51 buffers on it against
the early delay of the port. It meets setup by +250.9 ps, down from
+692.5 ps. In the reduced block the worst path also starts at a port, the
APB address, and most of its cells are hold buffers.

In the reduced block the hook also writes the worst setup path between
every pair of units (``signoff_WC_between.txt`` in the layout's reports).
The peer ack from the receive order unit into the scheduler's selective
queue, which was the worst path of the placed netlist, meets setup by
+800.8 ps at WC (``u_rx_order.rxo_peer_ack_q[0]`` to
``u_tx_sched.sch_queue_q[2][2]``, 43 cells). The worst path between units
runs from the transmit buffer's base sequence number into the same queue
entry (+787.1 ps, 42 cells). Neither comes near failing, so the ack path
stays as it is.

Gate level
~~~~~~~~~~

The netlist of ``make synth SYN_TOP=acf_link`` (43,573 cells and 5,910
registers in this run) also runs in the simulator, in the same way as the
codec's. The simulator reads it with the platform's cell models and the
register-file model, with timing off, and every flop and macro output starts
at X. ``dv/gate/acf_link_gate.sv`` stands in for ``acf_link``, so the link
testbenches run unchanged on two netlist instances back to back. The units'
bound checkers are not in the top-level file list, and they could not bind
into the flat netlist anyway.

``make gate-link-sim`` runs the top-level test ``link_random`` with seed 1
(``GATE_LINK_SEED``) and 3,000 flits each way (``GATE_LINK_FLITS``). That
seed draws a one-way delay of 122 cycles and about 3% bad flits on each
line (flipped bits, poison and cut flits), so the run also goes through
replays, stray beats and a full receive window. The expected values come
from the testbench's reference model, as in the RTL run.

``make gate-link-reset-x`` runs ``dv/gate/tb_link_reset_x.sv``, which joins
two ends through a line of 12 cycles that stalls and poisons a beat now and
then. It samples nine control outputs of each end at every falling edge:
``link_up``, ``retrain_req``, ``line_tx_valid``, ``line_tx_sof``,
``rx_out_valid``, ``rx_out_sof``, ``tx_in_ready``, ``pready`` and
``pslverr``. They must never be X. Every output must be low in reset and in
the cycle in which reset is released, which is how the link testbench reads
the first cycle after reset. Line and protocol data must be known whenever
their valid is high. The test resets both ends from X, then end B alone in
mid-traffic, after which both ends must raise ``retrain_req``, and then both
ends in mid-traffic, after which neither may. Every control output must go
high after each reset of both ends, and every flit taken must be delivered.
The file list ``dv/gate/link_reset_x.f`` runs the same test on the RTL.

``make gate-link`` runs both targets. The results below are single runs with
2 simulation threads, compilation included.

=========================== ========================== ============================ ======
Check                       Target                     Result                       Time
=========================== ========================== ============================ ======
link_random, 3,000 flits    ``make gate-link-sim``     passed, 15,991 checks,       39 s
each way                                               3,000 flits delivered each
                                                       way after 286 and 295
                                                       replays
Reset from X, netlist       ``make gate-link-reset-x`` passed, 4,404 checks (30 in  7 s
                                                       reset, 492 idle, the rest
                                                       with traffic)
Reset from X, RTL           ``make test-link_reset_x`` the same 4,404 checks passed 2 s
=========================== ========================== ============================ ======

To see the reset check fail, we removed the reset of one flop at a time in
copies of the netlist, outside the project, and ran ``gate-link-reset-x``
on each with ``GATE_LINK_NETLIST``. Every run failed.

=================================== ==============================================
Flop without reset                  Outcome
=================================== ==============================================
``u_rx_order.rxo_link_up_q``        ``link_up`` X from the first check in reset
``u_tx_sched.sch_fifo_count_q[0]``  ``line_tx_valid`` and ``line_tx_sof`` X from
                                    the first rising edge after reset
``u_rx_check.rxc_in_flit_q``        ``rx_out_valid`` and ``rx_out_sof`` X from
                                    cycle 342 after reset, in the first traffic
``u_tx_buf.txb_wr_beat_q[0]``       ``tx_in_ready`` X from cycle 308 after reset,
                                    in the first traffic
``u_regs.apb_ready_q``              ``pready`` X in the first reset, 2 checks
                                    failed
=================================== ==============================================

An inverter on ``rx_out_data[5]`` changed to a buffer failed
``gate-link-sim`` (200 flits) on every delivered flit.

Lane block
----------

The lane block has two clocks, ``clk`` and ``phy_rx_clk``, both at 360 MHz,
so it has constraints of its own (``syn/acf_lane.sdc``). ``make synth
SYN_TOP=acf_lane`` takes the file list ``rtl/acf_lane.f`` and these
constraints from the top's name, and so does ``make synth`` for each unit
of the block. ``SYN_PLACE=1`` places and repairs the netlist as for the
other blocks, and the placed figure is the one we quote.

Each unit is synthesized alone at its default parameters, for example
``make synth SYN_TOP=acf_lane_align``. A unit alone is timed against the
clock ports it has. The FIFO has two, and ``wr_clk`` is timed as
``phy_rx_clk`` and ``rd_clk`` as ``clk``. The reset unit
``acf_lane_rx_reset`` has both of the block's clock ports. Every other unit
has one port named ``clk`` and gets that clock alone, whichever clock
drives it in the block, so its ports that cross to the other clock are
timed as ordinary ports there. One alignment unit is one lane, and the
block holds 35 of them.

Constraints
~~~~~~~~~~~

Both clocks have a period of 2,777 ps and 50 ps of setup uncertainty, and
the ports have the decoder's delays (20% of the period late, 2% early for
inputs and 0 for outputs). ``phy_rx_data`` and ``phy_rx_err`` are timed
against ``phy_rx_clk``, and every other port but ``phy_rx_rst_n`` against
``clk``. ``phy_rx_rst_n`` may move at any time and only a synchronizer in
``clk`` takes it, so it has no input delay and no hold check. A limit of one
period still bounds its path, because the receive half's reset latency of
three or four ``clk`` edges counts on it.

Each reset of the receive half comes from a flop of the clock it resets.
``rx_rst_n`` is a ``clk`` flop and ``phy_rst_n`` the last flop of a
synchronizer in ``phy_rx_clk`` (see Lane block microarchitecture, Reset
domains). So their recovery and removal checks are ordinary paths of one
clock. The only clear pins that a reset reaches from the other clock are
those of the synchronizer that makes ``phy_rst_n``, which ``rst_n`` clears.
Its release there is harmless, because the synchronizer's input
(``rx_rst_n``) is still low then. As for the decoder, the reset trees get
their buffers only in layout, so before that we time data pins only, and
the false path covers every clear pin.

================================== ======================================= ===========================================
Exception                          Paths                                   Reason
================================== ======================================= ===========================================
Asynchronous clock groups, paths   between ``clk`` and ``phy_rx_clk``      no fixed phase or frequency relation, and
kept                                                                       the paths stay so that the limits below
                                                                           can bound them
No hold check, each way            between the two clocks                  the edges meet at any phase
False path                         to the clear pins of every register     unbuffered reset trees before layout
No input delay, limit from         ``phy_rx_rst_n`` to its synchronizer    moves at any time, and the reset latency
``phy_rx_rst_n``                                                           counts on one period
Limit to each synchronizer's first FIFO pointers both ways, configuration, a gray pointer never has two bits in
flop                               read and cause toggles and their        flight when it is sampled
                                   acknowledges, status levels, the reset
                                   request, the receive half's reset into
                                   ``phy_rx_clk`` and back
Limit through ``reg_cfg_data`` and configuration record and read tag into  held from the toggle until it is
``reg_rd_tag``                     ``phy_rx_clk``                          acknowledged, and taken two synchronizer
                                                                           flops after it
Limit through ``rxs_rd_tag`` and   the answer to a read into ``clk``       held until the next request, and taken two
``rxs_rd_data``                                                            synchronizer flops after its toggle
Limit from the FIFO's storage      FIFO entries into ``clk``, when they    an entry is written before the pointer that
                                   are flops                               shows it enters the synchronizer
================================== ======================================= ===========================================

Each limit is one period (2,777 ps) and leaves out clock latency, so that
after the clock tree it still bounds the data path alone. The clock groups
keep their paths (``-allow_paths``) because the timer otherwise drops a
maximum delay between two clock groups, and the crossing would go
unchecked. A path between the clocks that no limit named would then be
timed as if the clocks were related. On the placed netlist of ``make synth
SYN_TOP=acf_lane SYN_PLACE=1`` we listed every path from one clock to the
other with the timer (225 endpoints into ``phy_rx_clk`` and 73 into
``clk``), and each one ended under a limit: the 29 synchronizer inputs, the
registers of the receive half that take the configuration record and the
read tag, and the registers of the register unit that take the answer. At
the default FIFO_DEPTH of 16 the FIFO's storage is register-file macros,
whose ports each have their own clock, so the storage limit finds nothing
there.

Note that the timer stops at a clear pin and does not follow it to the
flop's output unless ``sta_preset_clear_arcs_enabled`` is set, and it is
not set in ``make synth``. A reset's effect on the flops that sample a flop
it clears is therefore in none of the figures below. We timed it once,
outside make, on the placed block with that variable set:

* from ``rx_rst_n`` to flops and ports outside the receive half (the
  register unit's answer, capture and cause registers, ``rx_out`` and the
  FIFO's read port), setup met by 1,700 ps at the slow corner and hold by
  170 ps at the fast corner. Every such path into ``phy_rx_clk`` ended
  under a limit and met it by 1,487 ps;
* from ``phy_rst_n``, setup missed at 27 endpoints, by up to 51 ps, all of
  them the PRBS check's ``aln_diff_q`` in alignment units. The worst runs
  through the cleared ``g_lane[4].u_align.aln_label_q[0]`` into
  ``g_lane[1].u_align.aln_diff_q[9]``. That register has no reset and is
  loaded with zero at every edge while the lane's seeded flag is clear,
  which it is throughout the reset, so a late value there lasts one cycle
  of a reset that lasts several. Hold met by 247 ps.

About 890 ps of the worst of these paths is the chain of slew buffers that
takes ``phy_rst_n`` to its 8,095 clear pins. The layout of the block should
time these paths with the variable set, and either buffer ``phy_rst_n`` for
them or keep the misses into ``aln_diff_q`` as an exception with this
reason.

Results
~~~~~~~

=================== ======= ========= ====== ====== ======== ====== ======== ======
Unit                Cells   Registers Area   Macros Setup,   Setup, Hold,    Hold,
                                      (um2)         no wires placed no wires placed
=================== ======= ========= ====== ====== ======== ====== ======== ======
acf_lane_tx         7,563   1,752     1,200  0      +1,311   +1,183 +35.0    +35.9
acf_lane_regs       832     209       134    0      +1,481   +1,400 +30.8    +31.4
acf_lane_rx_stat    20,505  4,063     3,002  0      +851     +613   +30.8    +31.3
acf_lane_align      1,013   246       155    0      +1,336   +1,139 +21.7    +22.0
acf_lane_deskew     2,397   463       344    0      +416     +476   +32.2    +32.9
acf_lane_remap      15,257  2,555     2,330  0      +1,579   +1,557 +21.7    +21.7
acf_lane_cdc_fifo   138     43        1,675  6      +1,497   +1,491 +12.8    +13.6
acf_lane_rx_reset   18      8         3.7    0      +2,068   +2,062 +30.8    +30.9
acf_lane            82,602  17,703    14,362 6      -40,556  +634   -2.2     -0.8
=================== ======= ========= ====== ====== ======== ====== ======== ======

Setup slack is the worst at the slow corner and hold slack the worst at the
fast corner, in ps, over every path group and crossing. Each row comes
from ``make synth SYN_TOP=UNIT``, then the same with ``SYN_PLACE=1``. The
rows of ``acf_lane_regs``, ``acf_lane_cdc_fifo``, ``acf_lane_rx_reset`` and
``acf_lane`` were measured on the RTL with the receive half's reset unit.
That change touched neither the RTL nor the constraints of the other
units, and their rows are from the run before it. A unit takes a few seconds and the
whole block about 50 s without placement and two to three minutes with it.

Without wires the whole block misses setup at one path only, into the
synchronizer that takes ``phy_rst_n`` back to ``clk``
(``u_rx_reset.u_phy_reset_sync.sync_out_q`` to
``u_rx_reset.u_phy_up_sync.sync_meta_q``, -40,556 ps against its limit of
one period). That synchronizer's input sits on the same net as the 8,095
clear pins of ``phy_rst_n``, and without buffers the net is slow.
Placement buffers it, and the path then meets. The worst data path without
wires meets by 643 ps.

The only miss after placement is a hold miss of 0.8 ps (2.2 ps without
wires) from the remap's write register (``u_remap.rmp_wr_data_q[131]``) to
a write-data pin of the FIFO's macros, which ask for 50 ps of hold as in
the decoder's case (see Hold). Layout repairs it after the clock tree.

================= =============================================================
Unit              Worst setup path (placed)
================= =============================================================
acf_lane_tx       ``tx_next_repair_q[13]`` to ``tx_label_q[91]`` (27 cells)
acf_lane_regs     ``paddr[10]`` to ``apb_rdata_q[15]`` (12 cells)
acf_lane_rx_stat  ``rxs_rx_cnt_q[48]`` to ``rxs_rx_cnt_q[95]`` (49 cells)
acf_lane_align    ``aln_word_d2_q[6]`` to ``aln_count_q[10]`` (22 cells)
acf_lane_deskew   ``aln_label[71]`` to ``dsk_aligned[34]`` (port to port)
acf_lane_remap    ``fifo_full`` to ``rmp_wr_en`` (port to port, 1 cell)
acf_lane_cdc_fifo ``wr_en`` to ``fifo_no_room_q`` (10 cells)
acf_lane_rx_reset ``rx_rst_n_q`` to the port ``rx_rst_n`` (1 cell)
acf_lane          ``g_lane[32].u_align.aln_label_q[3]`` to
                  ``u_remap.rmp_src_s1[31]`` (38 cells)
================= =============================================================

The deepest logic of the block is in the receive statistics, where the
registered count of erased symbols in a beat is added into the 48-bit
ERASED counter, a 48-bit add in one cycle. It met by 652 ps in the run
before the deskew began to hold lost lanes. In the placed block it is not
among the five worst paths, which all run from a lane's label register
into the remap's lane selects and framing state and meet by 634 ps or
more. It stays as it is. If a layout showed it failing, the first fix would be to split
the counter into two halves with a registered carry. The transmitter's
worst paths recompute the labels and source selects of the map in force
from the repair set. In the alignment unit they run from the word window
through the ten-offset search for the sync word into the lane's period
counter and the register of the offset found. In the remap the worst path
is one gate from the port ``fifo_full`` to the port ``rmp_wr_en``, which in
the whole block runs from the FIFO's full register into its write side, and
the next ones run from the port ``dsk_aligned`` into the first stage of the
lane selects and the framing state. The crossbar, the framing decode and
the delay line read are not among the worst paths.

Size and layout
~~~~~~~~~~~~~~~

At 82,602 cells the whole block is past the 40,000 that we lay out in one
piece, so a layout would take each unit alone at its default size and the
whole block at a reduced size. The build parameters that keep the 320-bit
beat and the 35 lanes shrink it little. ``make synth SYN_TOP=acf_lane
SYN_PARAMS="SKEW_WORDS=1 AM_PERIOD=64"`` gave 74,911 cells and 14,988
registers in a run before the deskew began to hold lost lanes (about 1,000
cells more at the default size), and placed it meets setup by 635 ps and misses hold by 0.5 ps at
the FIFO's macros. At that size an alignment unit takes 873 cells, the
receive statistics 20,387, the remap 15,257 and the transmitter 7,514 (each
from ``make synth`` of the unit with the same ``SYN_PARAMS``). The 35
alignment units, the remap and the transmitter alone come to about 53,000
cells, so no size with 35 lanes and a 320-bit beat falls below 40,000. The
counter widths of the receive statistics are set by the specification and
are no build parameter. We propose the block at ``SKEW_WORDS`` = 1 and
``AM_PERIOD`` = 64 for the layout that joins the units, although it stays
past 40,000 cells.

FIFO storage
~~~~~~~~~~~~

The FIFO's 16 entries of 353 bits go through the two-clock RAM wrapper onto
six ``fakeregfile_128x64`` macros, each of which uses 16 of its 128 rows,
because the wrapper takes macros from 16 rows up. Each macro has a clock
per port, so the storage is no crossing path. We compared the other choice
once, outside make, with the wrapper's threshold raised in a copy so that
the entries are flops, and with synthesis allowed to build a memory of
5,648 bits from registers (by default it stops at 4,096). The FIFO alone
then takes 20,742 cells, 6,048 registers and 3,101 um2 and meets setup by
1,201 ps placed, against 149 cells and 1,677 um2 with the macros, so the
macros stay.

Not run for the lane block
~~~~~~~~~~~~~~~~~~~~~~~~~~

* any layout, of the units or of the reduced block,
* equivalence of a netlist to the RTL,
* gate-level simulation of the netlist,
* the reduced-size synthesis and the units whose RTL the receive reset
  change did not touch, again after it,
* a reset's effect through clear pins in ``make synth`` (timed once, see
  Constraints).

Not run
-------

The following were not run:

* a layout of the whole decoder, of either build, and of the link layer at
  its default size,
* layouts of the units of the reduced build,
* power.
