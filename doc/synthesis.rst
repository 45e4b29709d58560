====================
Synthesis and Layout
====================

.. sectnum::

Flow
====

The block is built for one clock of 2.5 ns (400 MHz) on the asap7 platform of the open reference
flow (OpenROAD-flow-scripts). Synthesis maps the RTL onto the RVT cells of the platform's SS NLDM
libraries (0.63 V, 100 C) and leaves out the cells that the platform bars from use (``*x1p*``,
``*xp*``, ``SDF*`` and ``ICG*``). The SRAM macros placed by the RAM wrappers are black boxes timed
by their Liberty views. Times are in picoseconds and areas in square microns, macros included.

The whole block is synthesized and timed by ``make synth``, with every unit kept as a module in
place. It is too large to lay out whole (section 3), so each unit is synthesized again on its own
and laid out at full size from one flow configuration (``syn/config.mk``) and one constraint file
(``syn/unit.sdc``), selected by ``UNIT``. The port delays of each unit come from the timing of the
block. The tools that run each step are named in ``tools/README.rst``. The make targets are given in
the following table. None of them runs in CI.

==================================  ====================================================================
Target                              Result
==================================  ====================================================================
``make synth``                      Whole block, reports and netlists in ``build/syn/lv_fe_top``
``make synth-unit UNIT=<module>``   One unit under the unit constraints, reports in ``build/syn/<module>``
``make budgets``                    Port delays of every unit from the block netlist, in
                                    ``syn/budgets.tsv``
``make pnr UNIT=<module>``          Synthesis, layout and equivalence check of one unit, results in
                                    ``build/pnr/<module>``
``make pnr``                        The same for every unit in turn, then the table of results
``make pnr-eq UNIT=<module>``       Equivalence check of the routed netlist alone
``make pnr-report UNIT=<module>``   Final report of the last layout of one unit again
``make pnr-summary``                Table of results and worst path of each check, from the last runs
``make pnr-block``                  The unit layouts timed together as the block at WC and BC, results
                                    in ``build/pnr/lv_fe_top``
``make gl-test``                    One top-level test on the block netlist, against Spike
``make gl-xreset``                  The block netlist from unknown state through reset
==================================  ====================================================================

Synthesis times the design against an estimate of the layout, which adds wire loads from the
technology LEF, a clock tree and buffers at the ports. High-fanout nets are left unbuffered in
the netlist for placement to repair. The worst setup slack of synthesis in this chapter is that
estimate.

``make pnr`` synthesizes the unit with the stages that the equivalence checker follows, runs the
open flow on that netlist from floorplan to the final report, and checks the routed netlist
against the unit RTL. ``NUM_CORES`` sets the cores of the layout (4 unless given). The layout is
timed after extraction at the WC corner (SS libraries, 0.63 V, 100 C) and the BC corner (FF
libraries, 0.77 V, 25 C). The macro Liberty views exist for one corner only and are used at both.
``syn/pnr_report.py`` reads the reports and gives the figures of section 4.

A unit is signed off when every net is routed, the router reports no DRC violation, setup and
hold slack are not negative at WC and at BC, and the routed netlist is proved equal to the unit
RTL.

Every macro shape that the RAM wrappers can place (``syn/macros.mk``) has a LEF, a Liberty and a
Verilog view in the platform. None has a GDS view, so the flow writes them as empty cells
(``GDS_ALLOW_EMPTY``).

Constraints
===========

Block
-----

``syn/lv_fe_top.sdc`` holds the constraints of the block, whose values are given in the following
table.

======================  ========  ============================================================
Constraint              Value     Note
======================  ========  ============================================================
Clock ``clk``           2500      The only clock
Clock uncertainty       50        Setup and hold
Input delay, maximum    1000      40% of the cycle, every data input
Input delay, minimum    50
Output delay, maximum   1000      40% of the cycle, every output
Output delay, minimum   50
``rst_n``               1000, 50  Only in the assembled timing (section 5), because the reset
                                  tree is unbuffered before placement
======================  ========  ============================================================

Port delays are placed on a virtual clock ``clk_io`` of the same period, so that a budget counts
from the edge at the registers on both sides of an interface. The design has no false paths and
no multicycle paths.

Units
-----

Every unit is synthesized and laid out with ``syn/unit.sdc``. It gives the clock, the margins and
the reset, and reads the port delays of the unit from ``syn/budgets.tsv``. Its values are given
in the following table.

=========================  =========  =========================================================
Constraint                 Value      Note
=========================  =========  =========================================================
Clock ``clk``              2500
Setup uncertainty          50         As in the block
Hold uncertainty           20         The routed tree is propagated, and jitter does not act
                                      between launch and capture on the same edge
Port delays                Table      ``syn/budgets.tsv``, one row for each port of each unit
                                      and one for each bit set apart from its port
Port delays, no row        1000, 50   The 40% budget of the block, maximum and minimum
``rst_n`` delay            1000, -50  Layout only, the block's input port less the unit's share
                                      of the tree spread (section 2.3, -25 for ``lv_ftq``), from
                                      ``syn/budgets.tsv``
Output load                None       Except where ``syn/units/<module>.sdc`` sets one, which
                                      ``syn/unit.sdc`` sources at its end
=========================  =========  =========================================================

A unit layout sees no load at its outputs, but a net that runs to several units carries their
input pins and port wires in the block. ``lv_flush_all`` of ``lv_ftq`` enters eight units, which
load it with 67.3 fF in the assembled layouts, so ``syn/units/lv_ftq.sdc`` gives it a load of 80
fF. A layout without it drove the net from a BUFx2 hold buffer, which took 220 ps to charge the
net in the block. A unit's own settings of the flow are in ``syn/units/<module>.mk``. The FTQ layout keeps
a setup reserve of 5 in repair (``SETUP_SLACK_MARGIN``), because its feed-throughs from the block
ports to ``lv_bpd_upd_valid`` and ``lv_pf_valid`` carry the hold buffers of their minimum delays,
and the layouts with a reserve of 0, 10 and 15 each missed WC setup or BC hold on them.

In the layout the virtual clock ``clk_io`` follows the clock tree of the unit, because its
neighbours in the block have trees of the same depth. A neighbour runs at the same corner as the
unit, so a port path is timed at each corner with the earliest and latest arrival of that
corner's tree. The router keeps one latency for a virtual clock in each timing mode, so each
corner is timed in a mode of its own (``syn/scenes.tcl``), and the constraints are copied into
every mode at the start of each step (``syn/scene_sdc.tcl``). The alignment is applied at every
step of the flow (``tools/README.rst``, Router settings). The latency of ``clk_io`` in each mode
at the end of every step that repairs or times the layout is written to
``port_clock_steps.rpt``. The final report (``syn/corners.tcl``) stops the alignment, sets the
latency of each corner from that corner's tree and writes the values used to
``6_port_clock.rpt``.

Synthesis does not time ``rst_n``, because the reset tree is buffered only by placement.

Port budgets
------------

``make budgets`` times the netlist of ``make synth`` with its units as modules
(``lv_fe_top.hier.v``) under the block constraints, once at the SS corner for the latest times
and once at the FF corner for the earliest. A hold uncertainty of 20 is added, as in the units.
Each unit pin is timed at the leaf pins of its net. Its arrival is that of the driver, and its
required time is the tightest over the loads on its own side of the port: the loads inside the
unit for an input, the loads in other units for an output. A pin whose net reaches a block port
through the top's own cells alone is a block-port pin, and every other pin is a unit pin.

Every net out of a unit is given a fixed delay of 100 at SS to its loads outside the unit
(``BUDGET_CROSS`` in ``syn/pnr.mk``), for the port buffers and wires that the two layouts add,
and each side takes half of it at the port. The times of a unit pin on such a net are thus the
arrival plus 50 and the required time less 50. A load behind a buffer of the top sees the whole
delay before that buffer. A unit between two nets then gets room for its own two port buffers
even where its path is short.

The budgets of a net between two units are derived so that the producer's output budget and
the consumer's input budget together never leave more than the cycle. A unit that meets its own
budgets then meets every path through it in the joined block, including paths through three
units, in which each unit is held to its own part. The rules are given in the following table,
where *a* and *r* are the latest arrival and the setup required time at SS, *e* and *h* the
earliest arrival and the hold required time at FF, *C* is 2,450 (the cycle less the setup
margin), *S* is the tree spread of 100 and *K* the tree span credited to the unit (0 unless
given).

===================  ===================================  ===================================
Pin                  Maximum delay                        Minimum delay
===================  ===================================  ===================================
Unit input           *T* = (*P* + (*a* + *r*) / 2) / 2    (*e* + *h*) / 2
Unit output          *C* - *T*                            20 - (*e* + *h*) / 2
Block-port input     *a*                                  *e* - *S* + *K*
Block-port output    *C* - *r* + *S* - *K*                20 - *h*
``rst_n``            1000, the block budget               50 - *S* + *K*
Untimed              1000, the block budget               50, the block budget
===================  ===================================  ===================================

A net is budgeted at the point *T*, the mean of two points. The point *P* = *C* *a* /
(*a* + *C* - *r*) divides *C* in the same ratio as the block divides the delay before the net
and after it, and so splits the slack of the worst path through the net in proportion to the
delay that each side spends, which is how the layouts were seen to grow (about 1.6 times the
delay of block synthesis on the crossing paths). The midpoint of *a* and *r* splits it evenly,
which covers the port buffers and wires that every crossing adds whatever its delay, and which
a register output of 90 in synthesis would otherwise lack. Each side thus gets half the slack
in proportion to its delay and a quarter outright. Along any path both points, and so *T*,
grow at least as fast as the delay, so a unit between two nets also gets its share. A net that
fails in the block gives each side its share of the miss. The hold slack of a net is split in
half, and the producer must not be earlier than the point that the consumer assumes. The loads
inside the producer are left out of the output budgets, because the unit times them itself.

A block port keeps its own budget of the block, so its partner unit takes the whole slack. The block
times its ports against ``clk_io`` from the earliest register clock of the block (section 5.1),
while a unit layout times them from the earliest clock of its own tree. The minimum delay of a
block-port input and of ``rst_n`` is therefore lowered, and the maximum delay of a block-port output
raised, by the tree spread *S*. This must cover the latest less the earliest register clock of every
unit tree (section 5.3), and ``make pnr-block`` fails when the spread of the block exceeds it. The
units of small trees (``lv_csr_evt``, ``lv_crit``, ``lv_thr``, ``lv_itlb``, ``lv_csr``) need this
margin most, because their registers are clocked late in the balanced block.

The balanced block puts the latest register clock of every unit at the latest of the block, so
the earliest clock of a unit lies at most *S* less its own tree span after the earliest of the
block. A unit layout times its block ports from the earliest clock of its own tree, so the whole
*S* counts that span twice. A unit with a deep tree can therefore be credited part of its span
(*K*, ``TREE_SPAN`` in ``syn/pnr_report.py``), and its block ports are budgeted with *S* - *K*.
The credit must not exceed the span of the unit's layout at either corner
(``6_port_clock.rpt``), which ``make pnr`` checks before it signs a unit off, and
``make pnr-block`` fails when the earliest register clock of a unit lies more than *S* - *K*
after that of the block.

``lv_ftq`` is credited 25, below its tree span of 32.5 at BC and 38.5 at WC. Its block inputs
``lv_bred_valid`` and ``lv_res_*`` reach the outputs ``lv_flush_all``, ``lv_flush_ckpt``,
``lv_pf_valid`` and ``lv_bpd_upd_valid`` through two to five gates, and with the whole spread
these paths needed more hold delay at BC than their setup budgets leave at WC.

The project uses both measures. The unit layouts are held to the split budgets, and
``make pnr-block`` checks the joined layouts, which the budgets alone cannot prove, because the
wires between units are not in the block netlist. The delays of each port are the worst over its
bits, and a bit whose maximum or minimum delay lies more than 25 from those of its port gets a row
of its own after the port row, so that one late bit does not hold a whole bus to its budget. The
delays are written into ``syn/budgets.tsv`` with their reason. The two runs take about 22 minutes
side by side, each with a peak of about 9.7 GB, or about 10 minutes each one after the other on two
threads. Most rows come from an earlier netlist of the block, because the netlist of the current
RTL moves 196 of the 787 port rows by more than 25 and the units were laid out with the rows
kept. The rows of nets that the earlier netlist did not load come from later netlists: those of
``lv_bpd_upd_lost`` from the RTL that added it, and those of bits 209, 210, 241 and 242 of
``lv_bpd_upd_meta`` (loop direction used and loop direction of each slot) for both units from
the current RTL. The minimum delays of the block-port rows of ``lv_ftq`` follow its credit of
25.

The netlist has no placement, so it is timed without wires. Synthesis leaves high-fanout nets
unbuffered, and buffering them in the block netlist did not finish, so every net of more than 16
sinks is timed as the root of a buffer tree. For the latest times it drives the inputs of four
``BUFx4`` cells, the first level of a tree of fan-out four. For the earliest times it drives no
load, a bound below any tree, so the hold budgets err on the safe side. Wires and the deeper levels
of the trees make the late times of a placed block later than these, so an input budget can be
smaller and an output budget larger than the block leaves. The setup uncertainty of 50 is the only
allowance for that.

Block synthesis
===============

``make synth`` on the current RTL gave the figures in the following table. The run took 587
CPU-seconds and 330 s of wall time on two threads, on a machine shared with other work. Its peak
memory was not recorded.

=============================  ============
Figure                         Value
=============================  ============
Worst setup slack              +3.2
Slack before buffering         -580.8
Cells                          919,488
Registers                      171,614
Area                           237,610.1
=============================  ============

The slack before buffering is set by the high-fanout nets that synthesis leaves for placement to
buffer. ``lv_ftq`` forms the committed return address from one increment of the retired PC above
bit 2, and the instruction length only selects after it, so the path from ``lv_ret_rvc`` into the
committed return stack is no longer among those with the least slack.
The team's margin target of 125 (5% of the cycle) on every path is not met. The paths with the
least slack are given in the following table.

=================================================  ================================================  =====
Start                                              End                                               Slack
=================================================  ================================================  =====
``lv_bred_valid`` (port, 40% input budget)         ``u_itlb/lv_walk_drop_q`` (walk dropped)          +3.2
``u_conv/lv_cand_pc_q`` (candidate PC)             ``u_conv/lv_target_q`` (candidate target)         +6.2
``u_align/lv_data_f2`` (f2 block data)             ``u_align/u_ib.lv_mem_ib`` (instruction buffer)   +13.5
``u_btb/u_main`` RAM read register                 ``u_align/lv_prev_valid_q`` (block before)        +13.5
=================================================  ================================================  =====

Unit layouts
============

Results
-------

Each unit is synthesized under ``syn/unit.sdc`` with the split budgets of section 2.3 and laid out
at full size on the current RTL, with a mode for each corner (section 2.2), by
``make pnr UNIT=<module>`` with ``NUM_CORES`` and ``SYN_THREADS`` of 2 (3 for ``lv_align``). The
results are given in the following table. Cells are those of the unit synthesis and of the layout
(taps and fillers left out, hold and repair buffers counted). Setup is given as worst and total
negative slack, hold as worst slack, each corner with the port clock of its own tree (section 2.2).

==============  =========  =======  ======  ===  ===============  =======  ==========  =======  ===========  ======
Unit            Synthesis  Layout   Routed  DRC  WC setup         WC hold  BC setup    BC hold  Equivalence  Signed
                cells      cells                 WNS / TNS                 WNS / TNS                         off
==============  =========  =======  ======  ===  ===============  =======  ==========  =======  ===========  ======
``lv_bpd``      143,658    168,782  Yes     0    +77.3 / 0        +27.2    +216.4 / 0  +9.9     Proved       Yes
``lv_icache``   234,551    264,544  Yes     0    -84.8 / -1972.8  -3.7     +42.6 / 0   -3.5     Proved       No
``lv_btb``      76,246     93,076   Yes     31   +12.2 / 0        +16.9    +90.6 / 0   +8.8     Proved       No
``lv_ftq``      106,194    138,815  Yes     0    +5.0 / 0         +25.5    +125.1 / 0  +5.4     Proved       Yes
``lv_align``    109,326    134,895  Yes     0    +44.3 / 0        +12.6    +113.7 / 0  +11.3    No answer    No
``lv_ren``      83,149     100,815  Yes     0    +160.8 / 0       +11.0    +281.0 / 0  +8.6     Proved       Yes
``lv_pred``     69,443     81,784   Yes     0    +61.4 / 0        +6.6     +232.3 / 0  +10.2    Proved       Yes
``lv_itlb``     31,441     35,815   Yes     0    +61.3 / 0        +28.4    +376.2 / 0  +14.0    Proved       Yes
``lv_dec``      16,704     22,246   Yes     0    +113.3 / 0       +24.2    +254.4 / 0  +17.7    Proved       Yes
``lv_conv``     8,239      10,535   Yes     0    +217.0 / 0       +16.5    +345.4 / 0  +10.4    Proved       Yes
``lv_crit``     9,303      10,632   Yes     0    +169.5 / 0       +33.1    +321.8 / 0  +16.8    Proved       Yes
``lv_csr``      10,374     12,260   Yes     0    +296.4 / 0       +13.1    +319.6 / 0  +15.0    Proved       Yes
``lv_thr``      2,128      2,347    Yes     0    +770.2 / 0       +15.3    +799.4 / 0  +14.1    Proved       Yes
``lv_csr_evt``  637        884      Yes     0    +34.4 / 0        +38.8    +71.9 / 0   +11.6    Proved       Yes
==============  =========  =======  ======  ===  ===============  =======  ==========  =======  ===========  ======

Eleven units are signed off. The three misses are given in section 4.3. The layouts are
deterministic, and the twelve units whose RTL and budgets did not change since their last layout
were laid out again and gave the same figures to the last digit. Their equivalence checks ran
again and proved each netlist equal, except that of ``lv_align``, which was not run again on its
unchanged netlist and keeps the verdict of section 4.3. The wall time of each step and the peak
memory of each layout are given in the following table. The runs shared the machine with other
work, three or four layouts at a time, and the equivalence checks ran on two threads, except that
of ``lv_bpd``, which ran on five (``EQ_THREADS=5``).

==============  =========  ======  ===========  =======
Unit            Synthesis  Layout  Equivalence  Peak
                s          s       s            MB
==============  =========  ======  ===========  =======
``lv_bpd``      36         248     302          3,889
``lv_icache``   32         955     145          5,628
``lv_btb``      29         421     225          3,114
``lv_ftq``      55         366     47           3,171
``lv_align``    219        631     Not run      3,161
``lv_ren``      33         343     35           2,388
``lv_pred``     45         289     62           2,084
``lv_itlb``     20         105     13           907
``lv_dec``      16         63      6            661
``lv_conv``     10         44      4            432
``lv_crit``     4          46      3            432
``lv_csr``      3          42      3            438
``lv_thr``      3          36      1            388
``lv_csr_evt``  1          31      1            382
==============  =========  ======  ===========  =======

The registers of ``lv_bpd`` that synthesis merged or removed as constant are paired by the
checker's stages (``tools/README.rst``, Equivalence check).

The BTB places its macros in columns with a channel kept clear of cells in front of each pin edge
(``syn/units/lv_btb.mk``), because the ``fakeregfile_128x64`` macros of the indirect predictor
carry 212 pins on one edge and the router left spacing faults where cells or another macro stood
within 20 um of it.

Paths with the least slack
--------------------------

The paths with the least setup slack at WC in each unit are given in the following table.

==============  ===============================  =============================  ======
Unit            Start                            End                            Slack
==============  ===============================  =============================  ======
``lv_bpd``      ``u_tage[4]`` write-queue count  ``lv_bpd_steal_p0`` (port)     +77.3
``lv_icache``   ``lv_flush_all`` (port)          ``lv_tlb_kill_f1`` (port)      -84.8
``lv_btb``      ``lv_ras_addr_p2[59]`` (port)    ``u_ras.lv_spec_q[16][59]``    +12.2
``lv_ftq``      ``lv_bred_valid`` (port)         ``lv_pf_valid`` (port)         +5.0
``lv_align``    ``lv_ic_idx_f1[4]`` (port)       ``lv_al_idx_f1[4]`` (port)     +44.3
``lv_ren``      ``lv_flush_all`` (port)          ``u_tq.lv_fits_held_q[1]``     +160.8
``lv_pred``     ``lv_blk_upd_p2`` (port)         ``u_rgn.lv_reconv_q[27]``      +61.4
``lv_itlb``     ``lv_tlb_req_valid_f0`` (port)   ``lv_resp_ppn_q[24]``          +61.3
``lv_dec``      ``lv_ib_pc[259]`` (port)         ``u_rgn.lv_gfall_q[62]``       +113.3
``lv_conv``     ``lv_len4_q``                    ``lv_conv_wr_reconv[63]``      +217.0
``lv_crit``     ``lv_res_cond[1]`` (port)        ``lv_crit_pc_q[1]``            +169.5
``lv_csr``      ``lv_evt_rgn_open`` (port)       ``lv_csr_inc_q[120]``          +296.4
``lv_thr``      ``lv_pred_inv_entry[3]`` (port)  ``lv_thr_inc_entry_q[3]``      +770.2
``lv_csr_evt``  ``lv_pf_valid`` (port)           ``lv_evt_ic_pf`` (port)        +34.4
==============  ===============================  =============================  ======

Misses
------

Three units are not signed off. The layouts are deterministic, so a run of the same inputs gives
the same figures to the last digit.

``lv_icache`` misses setup at WC by 84.8 on 54 endpoints, and hold by 3.7 at WC and 3.5 at BC
(total -46.9). Every failing endpoint is an output to ``lv_itlb`` (``lv_tlb_kill_f1``,
``lv_tlb_req_vaddr_f0``, ``lv_tlb_req_valid_f0``) or ``lv_ic_valid_f1``, on a path that runs
through the cache from an input. The worst runs from ``lv_flush_all``, whose input budget of
1,622 and the output budget of 525 of ``lv_tlb_kill_f1`` leave 303 for the flush fan-out and one
gate. The request address waits for the select ``lv_fetch_go_f0``, which is formed from
``lv_fetch_valid_f0`` and fans out to the 64 bits of the address. The split budgets hold each net
to its share, and a path through a unit between two nets gets the sum of two shares, which for
these paths is less than their delay in the layout. The mend lies in the RTL: the request select
and the flush term of the kill move into ``lv_itlb``, with ``lv_fetch_pc_f0`` and
``lv_flush_all`` wired to it, so that these paths no longer run through the cache. This change
is not made.

``lv_btb`` meets timing but leaves 31 router DRC violations (18 end-of-line keep-out, 6 cut
spacing, 3 end-of-line spacing, 2 corner spacing and 2 metal spacing), all on one vertical line
at x = 158.3 um on M5, M6, V4 and V5, the pin edge of a macro column. A layout with
``CORE_UTILIZATION`` of 18 (``make pnr UNIT=lv_btb CORE_UTILIZATION=18``) is clean of DRC
violations but misses setup at WC by 244.2.

``lv_align`` meets timing and DRC, but its equivalence check gives no answer. From any start
state the check ends after 1,786 s with no relation found between the registers, and names 30
registers that synthesis merged. From reset (``make pnr-eq UNIT=lv_align EQ_RESET=1``) it uses
its wall budget of 80 minutes and leaves the instruction-buffer outputs ``lv_ib_blk_end``
undecided. Neither counts as a proof.

Assembled timing
================

Method
------

``make pnr-block`` times the unit layouts together as the block, so that the paths from one unit
into another, the load that each unit's inputs put on its neighbours' outputs and the reset tree
from the block port into every unit are timed. Each corner is timed in a run of its own, with the
SS libraries at WC and the FF libraries at BC and the macro views at both.

A run reads the routed netlist (``6_final.v``) of every unit and the parasitics
(``6_final.spef``) that the final step of the unit flow extracts, and a top that joins the unit
instances by name. The RTL top decodes FENCE.I for the cache and ties the micro-op cache events
of the counters to zero, so it is synthesized with every unit a black box. The parasitics of each
unit are read under its instance, and on a net between two units the parasitics of both are
summed at the port. A unit that has no layout is read as a module of ports alone, so that the
rest of the block is still timed.

The constraints are those of the block (``syn/lv_fe_top.sdc``, section 2.1), with the clock
propagated through the tree of every unit. ``rst_n`` keeps the budget of a data input, and the
recovery and removal checks of the library's set and reset flip-flop are timed. The hold
uncertainty is 20, as in the units. The latency of ``clk_io`` at each corner spans the earliest
to the latest clock arrival at a register of the block, because the port budgets count from the
edge at the registers.

The block has no clock tree of its own. ``BLOCK_CLOCK`` selects how the block clock port reaches
the units, as given in the following table.

===============  ===============================================================================
``BLOCK_CLOCK``  Clock at the units
===============  ===============================================================================
``balanced``     The clock root of each unit is delayed so that its latest register clock meets
                 the latest of the block, as a block clock tree that balances the units would.
                 This is the default
``direct``       The port drives the clock pin of every unit with no wire and no buffer, so two
                 units differ by the insertion delays of their own trees
===============  ===============================================================================

The report of each corner (``build/pnr/lv_fe_top/<mode>/<corner>.rpt``) holds the sections
given in the following table.

=================================  =============================================================
Section                            Content
=================================  =============================================================
``block``                          The netlist and parasitics read for each unit, or ``missing``
``parasitics``                     Drivers without parasitics in all and inside the unit
                                   layouts, and drivers of nets between two units
``clock``                          Latency of ``clk_io``, and the earliest and latest clock
                                   arrival and the root delay of each unit
``setup``, ``hold``                Worst and total negative slack over every check, recovery and
                                   removal included, the worst paths of each path group and
                                   every failing endpoint
``recovery``, ``removal``          The same for the asynchronous set and reset pins
``crossing setup``,                The worst paths into each unit that leave another unit
``crossing hold``
=================================  =============================================================

``syn/pnr_report.py`` reads both reports and prints the figures and the worst crossing paths,
each with the delay in each unit. ``make pnr-block`` fails when a unit has no layout or
parasitics, when a driver with a load inside a unit layout has no parasitics, when a section is
missing or a line of it cannot be read, and when any slack is negative.

Limits
------

The block has no floorplan, so the wires between units are not timed. A net between two units
carries the wires of both layouts and the input pins of the receiving unit, and no wire between
the two ports. The wire on the receiving side is counted as load, but it is not joined to the
driver by resistors, so its resistance is left out. The wires from the block ports to the clock
and reset pins of the units are not timed either. The only allowance for them is the clock
uncertainty of 50 for setup and 20 for hold, the same as within a unit, so the slack of the
crossing paths is what is left for the wires between units and for the skew of a block clock
tree. Each unit's parasitics come from the one extraction corner of the platform and serve at
both corners. The block ports carry no load and no driving cell.

Results
-------

All fourteen units were timed from the layouts of section 4.1, of 1.08 million cells in all. A
corner took 21 to 31 s on four threads, with a peak of 3.6 GB. The results are given in the
following table.

========  ======  =======================  =======================  ========  ========
Clock     Corner  Setup                    Hold                     Recovery  Removal
                  WNS / TNS                WNS / TNS
========  ======  =======================  =======================  ========  ========
balanced  WC      +108.2 / 0               +42.9 / 0                +441.7    +138.6
balanced  BC      +762.0 / 0               +9.0 / 0                 +942.0    +77.2
direct    WC      -149.3 / -6,833.8        -179.5 / -199,948.1      +284.9    +35.6
direct    BC      +639.4 / 0               -107.2 / -186,445.0      +842.9    +18.6
========  ======  =======================  =======================  ========  ========

With balanced clocks the assembled block meets 2.5 ns at WC and BC, on every path between units,
from the block ports and through the reset tree, so ``make pnr-block`` passes. The spread of the
register clocks of the block is 83.1 at WC and 49.4 at BC, within the tree spread of 100 that the
port budgets allow (section 2.3). Every path inside ``lv_icache`` that misses its unit budget
(section 4.3) meets in the block, because those budgets hold each net to its share of a path and
the joined path has slack left on its other nets. The paths with the least setup slack at WC into
each of the units that hold them are given in the following table, with the delay spent in each
unit where the check reports it.

================================  ======================================  ======  ==========================
Start                             End                                     Slack   Delay
================================  ======================================  ======  ==========================
``lv_res_valid[0]`` (port, 1000)  ``u_itlb/lv_resp_ppn_q``                +108.2  251.2 in ``lv_ftq``,
                                                                                  151.9 in ``lv_icache``,
                                                                                  901.7 in ``lv_itlb``
``lv_ret_pc[193]`` (port, 1000)   ``u_btb/u_ras.lv_ret_addr_q``           +121.0  1,175.8 in ``lv_ftq``,
                                                                                  137.7 in ``lv_btb``
``lv_res_diverged[1]`` (port,     ``u_bpd/u_loop.lv_loop_spec_q``         +158.3  290.6 in ``lv_ftq``,
1000)                                                                             959.4 in ``lv_bpd``
``lv_res_valid[0]`` (port, 1000)  ``u_dec/lv_shadow_q``                   +171.9  484.1 in ``lv_ftq``,
                                                                                  777.4 in ``lv_dec``
``u_btb/u_main`` RAM macro        ``u_align/lv_valid_f2``                 +224.6  1,114.6 in ``lv_btb``,
                                                                                  709.7 in ``lv_ftq``,
                                                                                  366.6 in ``lv_align``
================================  ======================================  ======  ==========================

The full flush of ``lv_ftq`` drives the 67.3 fF of its net in the block from a BUFx12 cell, as its
output load asks (section 2.2), so the paths from ``lv_bred_valid`` through it into the
instruction buffer of ``lv_align`` are no longer among the worst into that unit.

With direct clocks the unit trees differ by up to 417.7 at WC, and setup and hold fail between
units and from the block ports. These figures show what a block clock tree must balance, and no
such tree exists (section 5.2).

Netlist checks
==============

Equivalence
-----------

``make pnr`` ends with the equivalence check of the routed netlist (``6_final.v``) against the
unit RTL, with the registers not paired one to one and the synthesis stages as hints. The check
has a wall-time budget of 80 minutes unless ``EQ_WALL`` gives another. Only a proof counts as a
pass. The verdict of each unit is in the table of section 4.1.

Block netlist
-------------

The netlist of ``make synth`` (``build/syn/lv_fe_top/lv_fe_top.v``) of the current RTL was
simulated with the platform's RVT cell models without timing and with the team's own macro models.
The results are given in the following table.

=====================  ================================================================  =======
Check                  Result                                                            Verdict
=====================  ================================================================  =======
``make gl-xreset``     Every handshake output of the block (``lv_axi_arvalid``,          Pass
                       ``lv_axi_rready``, ``lv_ptw_req_valid``, ``lv_dis_valid``,
                       ``lv_dis_slot_valid``, ``lv_rgn_valid``, ``lv_csr_req_ready``,
                       ``lv_csr_resp_valid``) was known in every cycle from the second
                       of 16 reset cycles to 200 cycles after reset, with the netlist
                       started from X and the inputs idle
``make gl-test``       ``isa_csr`` ran to its end in 6,290 cycles and retired 4,995      Pass
                       instructions, each compared with Spike without a difference
=====================  ================================================================  =======

The X-reset testbench (``dv/gl/lv_xreset_tb.sv``) fails a run in which reset is never asserted. The
gate-level test leaves out the bound checkers and the observation modules that probe signals inside
the units, because the flat netlist no longer has them, so the transaction-level model is not run.
The testbench ends a run without the model only when it is built with ``LV_GATE_LEVEL`` defined,
which ``make gl-test`` alone does, and the run then prints that the model was not run. Built from
the RTL with the same two testbench files and without the define, ``isa_csr`` fails at its end
because the model is not attached.

Not run
=======

The items below were not done on the current RTL.

* The block has no floorplan and no clock tree, so the wires between units and from the block
  ports to the units are not timed, and the balanced clocks of section 5.3 stand in for a block
  clock tree (section 5.2).
* The port budgets were not compared with the timing of a placed block, whose wires and deeper
  buffer levels they leave out (section 2.3).
* The RTL mend of the ``lv_icache`` paths into ``lv_itlb`` (section 4.3) was not made, and
  ``lv_icache``, ``lv_btb`` and ``lv_align`` are not signed off.
* The equivalence check of ``lv_align`` was not run again, because its netlist did not change
  (section 4.1).
