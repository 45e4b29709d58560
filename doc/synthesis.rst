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
``rst_n``               None      The reset tree is unbuffered before placement
======================  ========  ============================================================

Port delays are placed on a virtual clock ``clk_io`` of the same period, so that a budget counts
from the edge at the registers on both sides of an interface. The design has no false paths and
no multicycle paths.

Units
-----

Every unit is synthesized and laid out with ``syn/unit.sdc``. It gives the clock, the margins and
the reset, and reads the port delays of the unit from ``syn/budgets.tsv``. Its values are given
in the following table.

=========================  ========  ==========================================================
Constraint                 Value     Note
=========================  ========  ==========================================================
Clock ``clk``              2500
Setup uncertainty          50        As in the block
Hold uncertainty           20        The routed tree is propagated, and jitter does not act
                                     between launch and capture on the same edge
Port delays                Table     ``syn/budgets.tsv``, one row for each port of each unit
                                     and one for each bit set apart from its port
Port delays, no row        1000, 50  The 40% budget of the block, maximum and minimum
``rst_n`` delay            1000, 50  Layout only, as the block's input port that drives it
=========================  ========  ==========================================================

In the layout the virtual clock ``clk_io`` follows the clock tree of the unit, because its
neighbours in the block have trees of the same depth. The alignment is applied at every step of
the flow (``tools/README.rst``, Router settings). The router keeps one latency for a virtual clock
over both corners, so in the layout steps ``clk_io`` spans from the earliest arrival of the BC
tree to the latest of the WC tree, which costs every port path the difference between the
corners. The final report (``syn/corners.tcl``) therefore stops the alignment and checks each
corner with the earliest and latest arrival of that corner's own tree, because a neighbour in
the block runs at the same corner. The latencies it used are written to ``6_port_clock.rpt``.
Synthesis does not time ``rst_n``, because the reset tree is buffered only by placement.

Port budgets
------------

``make budgets`` times the netlist of ``make synth`` with its units as modules
(``lv_fe_top.hier.v``) under the block constraints, once at the SS corner for the latest times
and once at the FF corner for the earliest. A hold uncertainty of 20 is added, as in the units.
Each unit pin is timed at the cells inside the unit on its net. The delays of each port are
the worst over its bits, and a bit whose maximum or minimum delay lies more than 25 ps from
those of its port gets a row of its own after the port row, so that one late bit does not hold
a whole bus to its budget. The delays are written into ``syn/budgets.tsv`` with their reason, as
given in the following table. The two runs took 10.2 minutes one after the other, with a peak of
7.6 GB.

=========  =======================================  ==========================================
Port       Maximum delay                            Minimum delay
=========  =======================================  ==========================================
Input      Latest arrival in the block at SS        Earliest arrival in the block at FF
Output     2,450 less the setup required time at    20 less the hold required time at FF
           SS
Untimed    1000, the block budget                   50, the block budget
=========  =======================================  ==========================================

An output is timed at its driver, whose required time also holds the loads inside the unit, so
its delays err on the safe side. A port that has no timed path in the block (a constant input or
an unread output) keeps the block budget.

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

``make synth`` on the current RTL gave the figures in the following table. The run took 855
CPU-seconds on four threads, with a peak of 6.1 GB.

=============================  ============
Figure                         Value
=============================  ============
Worst setup slack              +27.0
Slack before buffering         -580.2
Cells                          937,711
Registers                      169,495
Area                           239,923.8
=============================  ============

The slack before buffering is set by the high-fanout nets that synthesis leaves for placement to
buffer. The team's margin target of 125 (5% of the cycle) on every path is not met. The paths
with the least slack are given in the following table.

============================================  ================================================  =====
Start                                         End                                               Slack
============================================  ================================================  =====
``u_dec/lv_insn_de_q`` (decode register)      ``u_dec/lv_shadow_ckpt_q`` (checkpoint shadow)    +27.0
``u_ftq/u_core.u_store.u_fix.u_ck_pd`` (RAM)  ``u_bpd/u_hist.lv_spec_fold_q`` (folded history)  +30.0
``u_conv/lv_cand_pc_q`` (candidate PC)        ``u_conv/lv_life_q`` (learner state)              +31.8
``lv_bred_valid`` (port, 40% input budget)    ``u_itlb/lv_resp_ppn_q``                          +36.4
============================================  ================================================  =====

Unit layouts
============

Results
-------

Each unit is laid out at full size by ``make pnr UNIT=<module> NUM_CORES=2``. The results are
given in the following table. Cells are those of the unit synthesis and of the layout (taps and
fillers left out, hold and repair buffers counted). Setup is given as worst and total negative
slack, hold as worst slack.

==============  =======  =========  =======  ======  ===  ==================  =======  ===============  =======  ===========  ======
Unit            Budgets  Synthesis  Layout   Routed  DRC  WC setup            WC hold  BC setup         BC hold  Equivalence  Signed
                         cells      cells                 WNS / TNS                    WNS / TNS                              off
==============  =======  =========  =======  ======  ===  ==================  =======  ===============  =======  ===========  ======
``lv_ren``      Derived  83,150     117,634  Yes     0    +51.3 / 0           +34.3    +283.7 / 0       +10.8    Proved       Yes
``lv_dec``      Derived  16,114     23,780   Yes     0    +172.8 / 0          +15.0    +433.2 / 0       +13.6    Proved       Yes
``lv_csr_evt``  40%      664        791      Yes     0    +114.8 / 0          +30.1    +279.8 / 0       +30.6    Proved       Yes
``lv_bpd``      Derived  175,346    207,092  Yes     0    +76.3 / 0           +11.3    +332.9 / 0       +8.8     No answer    No
``lv_icache``   Derived  236,856    274,219  Yes     0    -251.6 / -16,194.5  +30.8    -105.1 / -118.1  -115.7   Proved       No
``lv_align``    Derived  106,121    136,119  Yes     0    -68.1 / -493.9      +42.9    +6.3 / 0         +15.2    Proved       No
``lv_itlb``     Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_crit``     Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_conv``     Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_thr``      Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_csr``      Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_ftq``      Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_pred``     Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
``lv_btb``      Not laid out with the derived budgets
--------------  --------------------------------------------------------------------------------------------------------------------
==============  =======  =========  =======  ======  ===  ==================  =======  ===============  =======  ===========  ======

The column Budgets names the port delays of the layout. Derived stands for those of
``syn/budgets.tsv`` (section 2.3), and 40% for the block budget of 1000 and 50 on every data
port. ``lv_ren``, ``lv_icache`` and ``lv_bpd`` were synthesized under the 40% budget and laid out
with the derived delays. ``lv_dec`` and ``lv_align`` were synthesized and laid out with the
derived delays.

``lv_bpd`` meets timing at both corners, but its equivalence check gave no answer within 45
minutes on two threads. It ended with 230 compare points undecided and 414 registers without a
partner, so the unit is not signed off.

``lv_icache`` was laid out once. It misses setup at WC on 1,003 endpoints and at BC, and hold at
BC on two outputs (-115.7 on ``lv_tlb_kill_f1``, total -142.6, and -26.9 on ``lv_ic_valid_f1``).
The worst path runs from the input ``lv_flush_mask`` through the kill select of the f1 entries
to the output ``lv_tlb_kill_f1``. The flush mask arrives from the FTQ at 1,885 and the ITLB needs
the kill 305 ps before the edge, so the derived delays leave this path 260 ps, and the routed
path takes about 510 ps. The same input fails the PLRU state (``u_tag.lv_plru_q``, 674
endpoints, down to -48.3) and the f1 output registers (down to -33.9). The fix belongs in the
RTL, by taking the flush mask into ``lv_icache`` through a register or by moving the ITLB kill
one cycle later.

Paths with the least slack
--------------------------

The paths with the least setup slack at WC in each unit laid out with the derived budgets are
given in the following table.

=============  ==============================  ==============================  ======
Unit           Start                           End                             Slack
=============  ==============================  ==============================  ======
``lv_ren``     ``u_r2.lv_payload_r2_q[1160]``  ``lv_r2_rvc[2]`` (port)         +51.3
``lv_dec``     ``lv_insn_de_q[64]``            ``lv_de_role[10]`` (port)       +172.8
``lv_bpd``     ``u_loop.lv_track_ent_q[1]``    ``lv_bpd_hist_p2[307]`` (port)  +76.3
``lv_icache``  ``lv_flush_mask[20]`` (port)    ``lv_tlb_kill_f1`` (port)       -251.6
``lv_align``   ``lv_ic_valid_f1`` (port)       ``lv_al_take_f1`` (port)        -68.1
=============  ==============================  ==============================  ======

Misses
------

The units below missed in two layouts each, and each is given with its best figure and its
cause. The best layouts of ``lv_ftq``, ``lv_pred`` and ``lv_btb`` ran under the 40% budget with the
port clock at zero latency, which took the latency of the clock tree from every output path.

* ``lv_align`` missed setup at WC by -68.1 (total -493.9) with the derived budgets, on the
  port-to-port path from ``lv_ic_valid_f1`` to ``lv_al_take_f1``, which carries the late
  ``lv_flush_mask`` of ``lv_icache`` on through the cache valid into the fetch take of the
  aligner.
* ``lv_ftq`` missed setup at WC by -315.4 (total -103,572) at 1,131 endpoints, 638 of them
  outputs, and its worst register path starts at the input ``lv_r2_ftq_idx``.
* ``lv_pred`` missed setup at WC by -292.5 (total -107,022), at 496 outputs reached from
  ``lv_al_idx_f1`` and ``lv_blk_slot_p2`` over port-to-port paths that keep 450 ps under both
  budgets, and at one register, ``u_table.lv_trn_spc_q`` (-3.1 from ``lv_pred_trn_pc`` through
  the slot PC increment).
* ``lv_btb`` ended with 537 router DRC violations (global routing -28.4 at WC), 524 of them at
  the pin edges of two ``fakeregfile_128x64`` macros of the indirect predictor, whose 212 pins on
  one edge faced another macro within 11 to 20 um even with the 10 um halo, 35% utilization and
  0.55 density of ``syn/units/lv_btb.mk``.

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

* ``lv_ftq`` is not signed off (section 4.3). Its layout steps were not given a port clock for
  each corner, and the hold buffers that they added on its failing input paths were not removed.
* The port budgets were derived from the block netlist before the p2 sent state of the FTQ was
  registered (CR-26). That change only shortens paths inside the FTQ, so the arrivals that the
  budgets give its neighbours are no earlier than those of the current block.
* The port budgets were not compared with the timing of a placed block, whose wires and deeper
  buffer levels they leave out (section 2.3).
* The layout steps time the ports against a port clock that spans both corners, and only the
  final report checks each corner with its own (section 2.2).
