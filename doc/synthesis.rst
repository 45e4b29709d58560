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
place. At about 950,000 cells it is too large to lay out whole, so each unit is synthesized again
on its own and laid out at full size from one flow configuration (``syn/config.mk``) and one
constraint file (``syn/unit.sdc``), selected by ``UNIT``. The port delays of each unit come from
the timing of the block. The tools that run each step are named in ``tools/README.rst``. The make
targets are given in the following table. None of them runs in CI.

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
``rst_n`` delay            1000, -50  Layout only, the block's input port less the tree spread
                                      (section 2.3), from ``syn/budgets.tsv``
=========================  =========  =========================================================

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

Earlier layouts timed both corners in one mode, so in their layout steps ``clk_io`` spanned from
the earliest arrival of the BC tree to the latest of the WC tree. Hold repair then worked against
an early port clock that neither corner has (section 4.3), and only the final report checked each
corner with its own tree. Every layout of section 4.1 was run with a mode for each corner.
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
even where its path is short. Without the allowance ``lv_csr_evt`` was given 36 for the path
from ``lv_pd_valid_f2`` to ``lv_evt_rdr_pd``, 28.5 in synthesis, and its layout missed it by
35.9 at WC.

The budgets of a net between two units are derived so that the producer's output budget and
the consumer's input budget together never leave more than the cycle. A unit that meets its own
budgets then meets every path through it in the joined block, including paths through three
units, in which each unit is held to its own part. The rules are given in the following table,
where *a* and *r* are the latest arrival and the setup required time at SS, *e* and *h* the
earliest arrival and the hold required time at FF, *C* is 2,450 (the cycle less the setup
margin) and *S* is the tree spread of 100.

===================  ===================================  ===================================
Pin                  Maximum delay                        Minimum delay
===================  ===================================  ===================================
Unit input           *T* = (*P* + (*a* + *r*) / 2) / 2    (*e* + *h*) / 2
Unit output          *C* - *T*                            20 - (*e* + *h*) / 2
Block-port input     *a*                                  *e* - *S*
Block-port output    *C* - *r* + *S*                      20 - *h*
``rst_n``            1000, the block budget               50 - *S*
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

A block port keeps its own budget of the block, so its partner unit takes the whole slack. The
block times its ports against ``clk_io`` from the earliest register clock of the block
(section 5.1), while a unit layout times them from the earliest clock of its own tree. The
minimum delay of a block-port input and of ``rst_n`` is therefore lowered, and the maximum
delay of a block-port output raised, by the tree spread *S*. This must cover the latest less
the earliest register clock of every unit tree, which was 86.6 at WC and 51.9 at BC in the last
assembled timing, and ``make pnr-block`` fails when the spread of the block exceeds it. The
units of small trees (``lv_csr_evt``, ``lv_crit``, ``lv_thr``, ``lv_itlb``, ``lv_csr``) need
this margin most, because their registers are clocked late in the balanced block.

The project uses both measures. The unit layouts are held to the split budgets, and
``make pnr-block`` checks the joined layouts, which the budgets alone cannot prove, because
the wires between units are not in the block netlist. The delays of each port are the worst
over its bits, and a bit whose maximum or minimum delay lies more than 25 from those of its
port gets a row of its own after the port row, so that one late bit does not hold a whole bus
to its budget. The delays are written into ``syn/budgets.tsv`` with their reason. On the current
RTL the two runs took 23 minutes one after the other on a shared machine, each with a peak of
about 9.3 GB.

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

``make synth`` on the current RTL gave the figures in the following table. The run took 861
CPU-seconds on four threads, on a machine shared with other work, with a peak of 6.2 GB.

=============================  ============
Figure                         Value
=============================  ============
Worst setup slack              +15.0
Slack before buffering         -747.4
Cells                          943,960
Registers                      170,044
Area                           240,688.4
=============================  ============

The slack before buffering is set by the high-fanout nets that synthesis leaves for placement to
buffer. The team's margin target of 125 (5% of the cycle) on every path is not met. The paths
with the least slack are given in the following table.

=================================================  ================================================  =====
Start                                              End                                               Slack
=================================================  ================================================  =====
``lv_bred_valid`` (port, 40% input budget)         ``u_bpd/u_loop.lv_loop_spec_q`` (loop counts)     +15.0
``u_align/lv_data_f2`` (f2 block data)             ``u_align/u_ib.lv_mem_ib`` (instruction buffer)   +17.7
``u_conv/lv_cand_pc_q`` (candidate PC)             ``u_conv/lv_conv_wr_size`` (body-size code)       +18.5
``lv_bred_valid`` (port, 40% input budget)         ``u_ftq/u_core.u_store.u_fix.lv_sn_fwd_q``        +34.6
=================================================  ================================================  =====

Unit layouts
============

Results
-------

Each unit is synthesized under ``syn/unit.sdc`` with port delays derived before the split of
section 2.3 and laid out at full size on the current RTL with a mode for each corner
(section 2.2), by ``make pnr UNIT=<module>``
with ``NUM_CORES`` and ``SYN_THREADS`` of 2 (3 for ``lv_align``). The results are given in the
following table. Cells are those of the unit synthesis and of the layout (taps
and fillers left out, hold and repair buffers counted). Setup is given as worst and total negative slack, hold as
worst slack, each corner with the port clock of its own tree (section 2.2).

==============  =========  =======  ======  ===  =============  =======  ===========  =======  ===========  ======
Unit            Synthesis  Layout   Routed  DRC  WC setup       WC hold  BC setup     BC hold  Equivalence  Signed
                cells      cells                 WNS / TNS               WNS / TNS                          off
==============  =========  =======  ======  ===  =============  =======  ===========  =======  ===========  ======
``lv_ren``      83,488     100,927  Yes     0    +259.8 / 0     +15.2    +363.6 / 0   +10.5    Proved       Yes
``lv_dec``      15,776     21,384   Yes     0    +246.0 / 0     +44.7    +440.6 / 0   +17.6    Proved       Yes
``lv_bpd``      175,757    204,618  Yes     0    +156.6 / 0     +22.0    +445.0 / 0   +10.3    Proved       Yes
``lv_btb``      75,545     92,529   Yes     0    +227.8 / 0     +20.8    +373.3 / 0   +13.3    Proved       Yes
``lv_ftq``      106,101    128,991  Yes     0    +83.4 / 0      +4.4     +229.9 / 0   +9.0     Proved       Yes
``lv_icache``   235,099    265,263  Yes     0    +191.4 / 0     +46.4    +310.0 / 0   +16.3    Proved       Yes
``lv_itlb``     31,369     33,986   Yes     0    +290.7 / 0     +30.5    +789.4 / 0   +14.8    Proved       Yes
``lv_align``    106,568    133,850  Yes     0    +64.5 / 0      +42.3    +248.2 / 0   +15.2    Proved       Yes
``lv_pred``     69,683     80,134   Yes     0    +253.5 / 0     +23.6    +402.2 / 0   +9.8     Proved       Yes
``lv_crit``     9,657      10,829   Yes     0    +885.5 / 0     +54.2    +1003.9 / 0  +17.0    Proved       Yes
``lv_conv``     8,219      10,398   Yes     0    +280.0 / 0     +31.8    +810.0 / 0   +19.2    Proved       Yes
``lv_thr``      2,118      2,303    Yes     0    +1122.0 / 0    +25.4    +1275.4 / 0  +19.5    Proved       Yes
``lv_csr``      10,365     11,517   Yes     0    +751.7 / 0     +15.6    +779.0 / 0   +20.8    Proved       Yes
``lv_csr_evt``  675        803      Yes     0    +725.9 / 0     +25.4    +768.8 / 0   +26.1    Proved       Yes
==============  =========  =======  ======  ===  =============  =======  ===========  =======  ===========  ======

Every unit is signed off. The wall time of each step and the peak memory of
each layout are given in the following table. The runs shared the machine with other work, two
layouts at a time, and the equivalence checks ran on two threads.

==============  =========  ======  ===========  =======
Unit            Synthesis  Layout  Equivalence  Peak
                s          s       s            MB
==============  =========  ======  ===========  =======
``lv_bpd``      77         1,190   693          4,536
``lv_icache``   42         731     117          5,827
``lv_btb``      29         796     346          3,108
``lv_ftq``      67         492     62           3,098
``lv_align``    84         495     384          3,222
``lv_ren``      31         320     55           2,377
``lv_pred``     35         301     53           2,048
``lv_itlb``     14         120     11           898
``lv_dec``      15         95      10           643
``lv_conv``     12         63      5            432
``lv_crit``     6          70      4            433
``lv_csr``      3          66      4            444
``lv_thr``      2          39      1            388
``lv_csr_evt``  1          60      2            382
==============  =========  ======  ===========  =======

The check of ``lv_bpd`` is the longest, because the next state of its folded histories is an XOR
of up to 64 of 2,048 history bits chosen by a pointer. The 414 registers of ``lv_bpd`` that synthesis merged or removed as constant are paired by the
checker's stages (``tools/README.rst``, Equivalence check).

The BTB places its macros in columns with a channel kept clear of cells in front of each pin edge
(``syn/units/lv_btb.mk``), because the ``fakeregfile_128x64`` macros of the indirect predictor
carry 212 pins on one edge and the router left spacing faults where cells or another macro stood
within 20 um of it.

Paths with the least slack
--------------------------

The paths with the least setup slack at WC in each unit are given in the following table.

==============  ==============================  ============================================  =======
Unit            Start                           End                                           Slack
==============  ==============================  ============================================  =======
``lv_ren``      ``lv_flush_all`` (port)         ``lv_r2_tq_new[0]`` (port)                    +259.8
``lv_dec``      ``lv_insn_de_q[162]``           ``u_rgn.lv_div_q``                            +246.0
``lv_bpd``      ``lv_hist_shift_p2[1]`` (port)  ``u_hist.lv_spec_ghr_q[1153]``                +156.6
``lv_btb``      ``lv_ras_pop_p2`` (port)        ``u_ras.lv_spec_q[29][43]``                   +227.8
``lv_ftq``      ``lv_pd_valid_f2`` (port)       ``u_core.u_store.u_tail.lv_rest_sel_q``       +83.4
``lv_icache``   ``lv_pf_valid`` (port)          ``lv_tlb_req_valid_f0`` (port)                +191.4
``lv_itlb``     ``lv_tlb_req_valid_f0`` (port)  ``lv_resp_flt_q[1]``                          +290.7
``lv_align``    ``lv_data_f2[91]``              ``lv_pd_idx_f2[0]`` (port)                    +64.5
``lv_pred``     ``lv_blk_final_p2`` (port)      ``lv_pred_force_p2[1]`` (port)                +253.5
``lv_crit``     ``lv_res_guard[1]`` (port)      ``lv_crit_pc_q[27]``                          +885.5
``lv_conv``     ``lv_cand_pc_q[3]``             ``lv_conv_wr_size[1]``                        +280.0
``lv_thr``      ``lv_ret_valid[3]`` (port)      ``lv_thr_ret_q[1]``                           +1122.0
``lv_csr``      ``lv_evt_rdr_pd`` (port)        ``lv_csr_inc_q[54]``                          +751.7
``lv_csr_evt``  ``lv_pd_valid_f2`` (port)       ``lv_evt_rdr_pd`` (port)                      +725.9
==============  ==============================  ============================================  =======

Misses
------

``lv_ftq`` missed setup at WC in its first three layouts with the derived budgets: -255.6, then
-119.5 after the p2 sent state was registered (CR-26), then -17.1 (total -57.5) on four
endpoints. These were reached from the inputs ``lv_r2_ckpt_valid`` (into the checkpoint fields
``u_core.u_store.u_fix.lv_sn_fields_q``) and ``lv_pd_target_f2`` (into the fetch PC
``u_core.u_front.u_pred.lv_pc_q``), and each of their paths carried five to ten hold buffers.
The layout steps of those runs timed both corners in one mode, and the early latency of the port
clock at WC lay about 95 ps before the earliest arrival of the WC tree (128.4 against 222.9 in
``6_port_clock.rpt``).

The fourth layout, the first with a mode for each corner, met setup at WC by +72.8 with 125,677
cells against 153,996 in the third. The layout of the current RTL meets it by +83.4 with no
failing endpoint and has 128,991 cells, 3,946 of them hold buffers. The paths from the same
inputs still carry hold buffers. Their number and delay on the path with the least setup slack at
WC from each input are given in the following table. The delay is that of the hold buffers and of
the wires into them, at WC.

==========================  ============================================  ========  =======  ==========
Start                       End                                           WC setup  Hold     Hold delay
                                                                          slack     buffers
==========================  ============================================  ========  =======  ==========
``lv_pd_target_f2[23]``     ``u_core.u_front.u_pred.lv_pc_q[23]``         +271.2    0        0
``lv_r2_ckpt_valid[1]``     ``u_core.u_store.u_fix.lv_sn_fields_q[425]``  +149.9    2        56.7
==========================  ============================================  ========  =======  ==========

Over the four paths with the least setup slack from each input, those from ``lv_pd_target_f2``
carry no hold buffer or one (up to 31.0) and those from ``lv_r2_ckpt_valid`` none to three (up to
97.8). On the worst path from ``lv_r2_ckpt_valid`` both sit between the last gate and the
register, where they may serve a shorter path into the same register. Which path needs them was
not examined.

An RTL change of the two input paths was also laid out with a mode for each corner. It took the
rename checkpoint valid through a register before the snapshot write and moved the predecode
target to the last multiplexer in front of the fetch PC. Unit synthesis improved from +17.0 to
+54.7, but the layout gave +50.5 of setup slack and -0.2 of hold slack at WC, so the change was
not kept and the RTL of the signed-off layout is unchanged.

Split budgets
-------------

The split budgets of section 2.3 were derived from ``make synth`` of the current RTL, and three
small units were laid out with them by ``make pnr UNIT=<module>``, two at a time with
``NUM_CORES`` and ``SYN_THREADS`` of 2. The results are given in the following table, with
slack as in section 4.1.

==============  ======  ======  =====  ==========  ======  ==========  ======  ===========  ======
Unit            Synth   Layout  DRC    WC setup    WC      BC setup    BC      Equivalence  Signed
                cells   cells                      hold                hold                 off
==============  ======  ======  =====  ==========  ======  ==========  ======  ===========  ======
``lv_crit``     9,309   10,657  0      +184.6 / 0  +25.7   +334.2 / 0  +16.7   Proved       Yes
``lv_csr_evt``  688     950     0      +15.9 / 0   +35.2   +55.7 / 0   +9.8    Proved       Yes
``lv_thr``      2,113   2,320   0      +775.6 / 0  +14.6   +805.9 / 0  +12.9   Proved       Yes
==============  ======  ======  =====  ==========  ======  ==========  ======  ===========  ======

Each unit spends less of the block's slack than under the earlier budgets, as intended. The
least setup slack of ``lv_csr_evt`` is on the path through it from ``lv_pd_valid_f2`` to
``lv_evt_rdr_pd``, which the crossing delay of section 2.3 gives 92. Every layout meets hold
with the lowered minimum delays of the block ports and of ``rst_n``. On every pair of a unit
output and a unit input of the same name on one net (6,432 bits), the two maximum delays add up
to at least 2,450 and the two minimum delays to at most 20.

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

All fourteen units were timed from the layouts of section 4.1, of 1.13 million cells in all. A
corner took 60 to 80 s on two threads, with a peak of 3.8 GB. The results are given in the
following table.

========  ======  =======================  =====================  ========  ========
Clock     Corner  Setup                    Hold                   Recovery  Removal
                  WNS / TNS                WNS / TNS
========  ======  =======================  =====================  ========  ========
balanced  WC      -645.0 / -1,037,188.1    -56.8 / -6,654.3       +400.4    -56.8
balanced  BC      +636.4 / 0               -22.7 / -2,214.5       +945.9    -22.7
direct    WC      -764.6 / -1,354,198.3    -312.0 / -1,708,903.2  +367.4    -155.4
direct    BC      +515.7 / 0               -167.1 / -951,425.5    +910.9    -72.0
========  ======  =======================  =====================  ========  ========

The assembled block does not meet 2.5 ns at WC. With balanced clocks 8,984 endpoints fail setup,
every one of them on a path that leaves one unit and ends in another or returns to the first.
These layouts were made with earlier budgets, which let each unit spend the slack of the whole
block on such a path and budgeted a path through three units as two crossings, so the units
together spend up to 645 more than the cycle. Within each unit every path meets, as section 4.1 gives. The worst path into each unit that
fails at WC with balanced clocks is given in the following table, with the delay spent in each
unit. The unit delay of the start includes its clock-to-output time, and the hold buffers that
the unit layouts placed on their outputs against the minimum port delays are counted in the
driving unit.

==============  =============================================  ==================================  ======  ==========================
Into            Start                                          End                                 Slack   Delay
==============  =============================================  ==================================  ======  ==========================
``lv_dec``      ``u_align/u_ib.lv_rd_ptr_ib``                  ``u_dec/u_rgn.lv_desc_type1_q``     -645.0  1,161.4 in ``lv_align``,
                                                                                                           876.8 in ``lv_pred``,
                                                                                                           1,029.5 in ``lv_dec``
``lv_ftq``      ``u_ftq/u_core.u_front.u_pred.lv_pc_q``        ``u_ftq/u_core.u_store.u_tail.``    -501.2  1,713.3 in ``lv_ftq``,
                                                               ``lv_rest1_pc_q``                           1,202.4 in ``lv_btb``
``lv_align``    ``u_ftq/u_core.u_front.u_pred.lv_tgts_p2``     ``u_align/lv_prev_valid_q``         -434.2  1,583.9 in ``lv_ftq``,
                                                                                                           886.5 in ``lv_pred``,
                                                                                                           379.1 in ``lv_align``
``lv_bpd``      ``u_ftq/u_core.u_store.u_fix.lv_fix_res_q``    ``u_bpd/u_hist.lv_spec_fold_q``     -295.0  817.5 in ``lv_ftq``,
                                                                                                           1,906.5 in ``lv_bpd``
``lv_ren``      ``lv_res_valid`` (port, 1000)                  ``u_ftq/u_core.u_store.u_fix.``     -275.0  280.4 in ``lv_ren``,
                                                               ``lv_sn_fields_q``                          1,419.5 in ``lv_ftq``
``lv_icache``   ``u_ftq/u_core.u_front.u_pred.lv_tgts_p2``     ``u_icache/u_f1.lv_flush_mask_q``   -168.1  1,583.9 in ``lv_ftq``,
                                                                                                           886.5 in ``lv_pred``,
                                                                                                           106.2 in ``lv_icache``
``lv_itlb``     ``u_ftq/u_tq.u_cq.lv_cq_rd_q``                 ``u_itlb/lv_resp_flt_q``            -114.7  1,166.1 in ``lv_ftq``,
                                                                                                           417.6 in ``lv_icache``,
                                                                                                           977.4 in ``lv_itlb``
==============  =============================================  ==================================  ======  ==========================

The paths into ``lv_conv``, ``lv_crit``, ``lv_csr``, ``lv_csr_evt`` and ``lv_thr`` meet setup at
WC, the least by +376.4 into ``lv_conv``. At BC every setup path meets. These failures are fixed
in the RTL, by registers at the unit boundaries of the paths above or by moving logic of the
three-unit paths into one unit, and the units are then laid out again with the split budgets
of section 2.3 derived from that block. Neither was done, and the known-issues list of the
README carries the miss.

With balanced clocks, hold and removal fail only from the block ports: ``rst_n`` into
``lv_csr_evt``, ``lv_crit``, ``lv_thr`` and ``lv_itlb``, and data inputs into ``lv_csr``,
``lv_itlb`` and ``lv_csr_evt``, 311 endpoints at WC. These units clock their registers 60 to 80
later than the earliest register of the block, from which the port clock ``clk_io`` starts. Every
hold path from one unit into another meets. With direct clocks the unit trees differ by up to
435 at WC, and hold also fails between units. The layouts of this table were made before the
port budgets took the tree spread (section 2.3), which now lowers the minimum delay of every
block-port input and of ``rst_n`` so that each unit layout repairs these paths itself.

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
``make gl-test``       ``isa_csr`` ran to its end in 6,393 cycles and retired 4,995      Pass
                       instructions, each compared with Spike without a difference
=====================  ================================================================  =======

The X-reset testbench (``dv/gl/lv_xreset_tb.sv``) fails when reset is never asserted, and then
reported 1,070 unknown handshake outputs on an earlier netlist. The gate-level test leaves out
the bound checkers and the observation modules that probe signals inside the units, because the
flat netlist no longer has them, so the transaction-level model is not run. The testbench ends a
run without the model only when it is built with ``LV_GATE_LEVEL`` defined, which ``make gl-test``
alone does, and the run then prints that the model was not run. Built from the RTL with the same
two testbench files and without the define, ``isa_csr`` fails at its end because the model is not
attached.

Not run
=======

The items below were not done on the current RTL.

* Only ``lv_crit``, ``lv_csr_evt`` and ``lv_thr`` were laid out with the split budgets of
  section 2.3 (section 4.4). The other units and the assembled timing of sections 4.1 and 5.3
  are those of the earlier budgets.
* The port budgets were not compared with the timing of a placed block, whose wires and deeper
  buffer levels they leave out (section 2.3).
* The paths between units that fail in the assembled timing (section 5.3) were not fixed in the
  RTL, and the block does not meet 2.5 ns at WC when its unit layouts are joined.
* The block has no floorplan and no clock tree, so the wires between units and from the block
  ports to the units are not timed (section 5.2).
* The hold buffers on the input paths of ``lv_ftq`` were not traced to the paths that need them
  (section 4.3).
