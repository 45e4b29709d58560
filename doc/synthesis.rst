====================
Synthesis and Layout
====================

.. sectnum::

Flow
====

The block is built for one clock of 2.5 ns (400 MHz) on the asap7 platform of the open reference
flow (OpenROAD-flow-scripts). Synthesis maps the RTL onto the RVT cells of the platform's SS NLDM
libraries (0.63 V, 100 C) without the cells that the platform bars from use (``*x1p*``,
``*xp*``, ``SDF*`` and ``ICG*``). The SRAM macros placed by the RAM wrappers are black boxes
timed by their Liberty views. Times are in picoseconds and areas in square microns, macros
included.

The whole block is synthesized and timed by ``make synth``, with every unit kept as a module in
place and built with the times of the whole block. It is too large to lay out whole, so every
unit is synthesized again on its own and laid out by the open flow under the router, with port
delays taken from the timing of the block. The tools that run each step are named in
``tools/README.rst``. The make targets are listed below. None of them runs in CI.

==================================  ===================================================================
Command                             Result
==================================  ===================================================================
``make synth``                      Whole block, reports and netlists in ``build/syn/lv_fe_top``
``make synth-unit UNIT=<module>``   One unit under the unit constraints, reports in ``build/syn/<module>``
``make budgets``                    Port delays of every unit from the block netlist, in
                                    ``syn/budgets.tsv``
``make pnr UNIT=<module>``          Synthesis, layout and equivalence check of one unit, results in
                                    ``build/pnr/<module>``
``make pnr``                        The same for every unit in turn, then the table of results
``make pnr-summary``                The table of results of the last runs
``make gl-test``                    One top-level test on the block netlist, against Spike
``make gl-xreset``                  The block netlist from unknown state through reset
==================================  ===================================================================

Synthesis times the design against an estimate of the layout, which adds wire loads from the
technology LEF, a clock tree and buffers at the ports. High-fanout nets are left unbuffered in
the netlist for placement to repair. The worst setup slack of synthesis in this document is that
estimate.

``make pnr`` synthesizes the unit with the stages that the equivalence checker follows, and then
runs the open flow from ``syn/config.mk`` with that netlist, from floorplan to the final report.
The layout is timed at the WC corner (SS libraries, 0.63 V, 100 C) and the BC corner (FF
libraries, 0.77 V, 25 C) after extraction. The macro Liberty views exist for one corner only and
are used at both. ``syn/pnr_report.py`` reads the reports and gives the figures below. A unit is
signed off when every net is routed, the router reports no DRC violation, setup and hold slack
are not negative at WC and BC, and the routed netlist is proved equal to the unit RTL.

Every macro shape that the RAM wrappers can place (``syn/macros.mk``) has a LEF view, a Liberty
view and a Verilog view in the platform. None has a GDS view, so the flow writes them as empty
cells (``GDS_ALLOW_EMPTY``).

Constraints
===========

Block
-----

``syn/lv_fe_top.sdc`` holds the constraints of the block. Its values are given in the following
table.

======================  ========  ============================================================
Constraint              Value     Note
======================  ========  ============================================================
Clock ``clk``           2500      The only clock
Clock uncertainty       50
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

Every unit is synthesized and laid out with ``syn/unit.sdc``, which gives the clock, the margins
and the reset, and reads the port delays of the unit from ``syn/budgets.tsv``. Its values are
given in the following table.

=========================  ========  ==========================================================
Constraint                 Value     Note
=========================  ========  ==========================================================
Clock ``clk``              2500
Setup uncertainty          50        As in the block
Hold uncertainty           20        The routed tree is propagated, and jitter does not act
                                     between launch and capture on the same edge
Port delays                Table     ``syn/budgets.tsv``, one row for each port of each unit
Port delays, no row        1000, 50  The 40% budget of the block, maximum and minimum
``rst_n`` delay            1000, 50  Layout only, as the block's input port that drives it
=========================  ========  ==========================================================

In the layout the virtual clock ``clk_io`` follows the clock tree of the unit, because its
neighbours in the block have trees of the same depth. Synthesis does not time ``rst_n``,
because the reset tree is buffered only by placement.

Port budgets
------------

``make budgets`` times the netlist of ``make synth`` with its units as modules
(``lv_fe_top.hier.v``) under the block constraints, once at the SS corner for the latest times
and once at the FF corner for the earliest, one corner a run. A hold uncertainty of 20 is added,
as in the units. Each unit port is timed at the cells inside the unit on its net. The delays of
each port, over its bits, are written into ``syn/budgets.tsv`` with their reason, as given in the
following table. The two runs took 8.5 minutes side by side on the shared machine, with a peak
of 7.6 GB each.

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

The netlist is timed without wires, because it has no placement. Synthesis leaves nets of more
than 16 sinks unbuffered, and buffering all of them in the block netlist did not finish a pass
in 52 minutes, so such nets are timed as the root of a buffer tree instead. For the latest times
each one drives the inputs of four ``BUFx4`` cells, the first level of a tree of fan-out four,
and the further levels are not counted. For the earliest times it drives no load, a bound below
any tree, so the hold budgets err on the safe side. Wires and deeper tree levels make the late
times of the placed block later than those of ``make budgets``, so an input budget can be
smaller and an output budget larger than the block leaves. The setup uncertainty of 50 is the
only allowance for that.

Block results
=============

``make synth`` on the current RTL, with every unit kept in place, gave the figures in the
following table. The run took 932 CPU-seconds, with a peak of 6.4 GB.

=============================  ====================================================
Figure                         Value
=============================  ====================================================
Worst setup slack              +3.0
Slack before buffering         -773.0
Cells                          947,920
Registers                      169,501
Area                           240,744.1
=============================  ====================================================

The slack before buffering is set by high-fanout nets, which synthesis leaves for placement to
buffer. The target of 125 ps (5% of the cycle) on every path is not met. The paths with the
least slack are given in the following table.

==============================================  ====================================================  =======
Start                                           End                                                   Slack
==============================================  ====================================================  =======
``u_align/lv_data_f2`` (f2 block register)      ``u_align/u_ib.lv_mem_ib`` (instruction buffer)       +3.0
``lv_bred_valid`` (port, 40% input budget)      ``u_align/u_ib.lv_count_ib``                          +17.2
``lv_bred_valid`` (port, 40% input budget)      ``u_ftq/u_core.u_store.u_fix.lv_sn_fwd_q``            +21.6
``lv_bred_valid`` (port, 40% input budget)      ``u_itlb/lv_resp_flt_q``                              +26.1
==============================================  ====================================================  =======

The paths from the f2 block register into the FTQ rest-fetch address and the repair return
address, the worst paths of earlier runs, were re-timed (CR-23) and are no longer among the
worst. The port budgets of section 2.3 were derived from an earlier block netlist of the same
unit boundaries.

Unit layouts
============

Each unit is laid out at full size by ``make pnr UNIT=<module> NUM_CORES=2``. The results are
given in the following table, with the port delays that each run used. Cells are those of the
unit synthesis and of the layout (taps and fillers left out, hold and repair buffers counted),
and setup and hold are given as worst slack and total negative slack.

==============  =======  =======  =======  ======  ===  ==================  =========  ===============  ===============  ===========
Unit            Budgets  Cells    Layout   Routed  DRC  WC setup            WC hold    BC setup         BC hold          Equivalence
==============  =======  =======  =======  ======  ===  ==================  =========  ===============  ===============  ===========
``lv_ren``      Derived  83,150   117,634  Yes     0    +51.3 / 0           +34.3 / 0  +283.7 / 0       +10.8 / 0        Proved
``lv_icache``   Derived  236,856  274,219  Yes     0    -251.6 / -16,194.5  +30.8 / 0  -105.1 / -118.1  -115.7 / -142.6  Proved
``lv_bpd``      Derived  175,346  207,092  Yes     0    +76.3 / 0           +11.3 / 0  +332.9 / 0       +8.8 / 0         No answer
``lv_dec``      Derived  16,114   23,780   Yes     0    +172.8 / 0          +15.0 / 0  +433.2 / 0       +13.6 / 0        Proved
``lv_csr_evt``  40%      664      791      Yes     0    +114.8 / 0          +30.1 / 0  +279.8 / 0       +30.6 / 0        Proved
``lv_itlb``     40% (Z)  31,206   35,868   Yes     0    +361.9 / 0          +59.0 / 0  +939.7 / 0       +16.4 / 0        Proved
``lv_crit``     40% (Z)  9,513    11,219   Yes     0    +669.1 / 0          +60.3 / 0  +1089.0 / 0      +15.2 / 0        Proved
``lv_conv``     40% (Z)  8,228    14,588   Yes     0    +232.6 / 0          +45.9 / 0  +1131.1 / 0      +18.5 / 0        Proved
``lv_thr``      40% (Z)  2,069    2,286    Yes     0    +993.9 / 0          +27.4 / 0  +1236.3 / 0      +19.7 / 0        Proved
``lv_csr``      40% (Z)  8,232    9,850    Yes     0    +718.8 / 0          +64.5 / 0  +1290.1 / 0      +19.7 / 0        Proved
``lv_ftq``      40% (Z)  103,462  177,280  Yes     0    -315.4 / -103,572   +13.4 / 0  +77.1 / 0        +9.2 / 0         Proved
``lv_align``    Derived  106,121  136,119  Yes     0    -68.1 / -493.9      +42.9 / 0  +6.3 / 0         +15.2 / 0        Proved
``lv_pred``     40% (Z)  73,203   95,810   Yes     0    -292.5 / -107,022   +45.5 / 0  +62.1 / 0        +9.7 / 0         Proved
``lv_btb``      40% (Z)  75,284   -        No      537  -28.4 (global)      +10.0      -                -                Proved
==============  =======  =======  =======  ======  ===  ==================  =========  ===============  ===============  ===========

The column Budgets names the port delays of the layout: Derived for those of ``syn/budgets.tsv``
(section 2.3), 40% for the block budget of 1000 and 50 on every data port. Rows marked (Z) are
earlier runs in which the virtual clock of the ports stayed at zero latency while the clock
tree reached the registers 370 to 420 ps later, because the flow did not apply the alignment
of the virtual clock that ``syn/unit.sdc`` relies on. Those runs gave every input path the
latency of the tree as extra setup time, took it from every output path, and checked hold at
inputs against the late clock. Their RTL is that of the current block, but their port paths
are to be timed again with the derived budgets. ``lv_csr_evt`` was laid out again with the
aligned clock under the 40% budget and met every check. ``lv_ftq``, ``lv_align``, ``lv_pred`` and
``lv_btb`` were laid out under the 40% budget with the zero-latency port clock too, before the
derived delays and the alignment existed.

``lv_ren``, ``lv_icache`` and ``lv_bpd`` were synthesized under the 40% budget, because the
derived delays were not ready when their unit synthesis ran, and laid out with the derived
delays. ``lv_dec`` was synthesized and laid out with the derived delays.

``lv_ren`` and ``lv_dec`` were routed without DRC violations, met setup and hold at WC and BC
with the derived delays and were proved equal to their RTL. ``lv_dec`` has 119 ps more setup
slack at WC than in its earlier run under the 40% budget and the zero-latency port clock.

``lv_bpd`` was routed without DRC violations and met setup and hold at WC and BC with the derived
delays, but its equivalence check gave no answer. A run with a budget of 45 minutes on two
threads ended with 230 compare points undecided and 414 registers without a partner, so
``lv_bpd`` is not signed off.

``lv_icache`` was laid out once and missed. It was routed without DRC violations, proved equal to
its RTL and met hold at WC, but missed setup at WC (-251.6, total -16,194.5, 1,003 endpoints)
and at BC (-105.1), and hold at BC on two outputs (-115.7 on ``lv_tlb_kill_f1``, -26.9 on ``lv_ic_valid_f1``). The worst
path runs from the input ``lv_flush_mask`` through the kill select of the f1 entries to the
output ``lv_tlb_kill_f1``. The derived delays give this port-to-port path 260 ps, because the
flush mask arrives from the FTQ at 1,885 and the ITLB needs the kill 305 ps before the edge,
and the routed path takes about 510 ps. The same late flush mask fails the PLRU state
(``u_tag.lv_plru_q``, 674 endpoints, down to -48.3) and the f1 output registers (down to
-33.9). The fix is in the RTL, by taking the flush mask into ``lv_icache`` through a register
or by moving the ITLB kill one cycle later, and was not made. Its best figure is that of this
run.

``lv_pred`` was laid out twice and missed setup at WC. Its routed netlist was proved equal to the
RTL, and it met hold at both corners and setup at BC. Of its 497 failing endpoints at WC, 496 are
outputs reached from input ports (``lv_al_idx_f1`` into the region PCs of the aligner,
``lv_blk_slot_p2`` into the p2 steering outputs), paths that carry both 40% budgets and so have
450 ps. In the block both ends of these paths are registers, and the block estimate meets them.
The one register endpoint is ``u_table.lv_trn_spc_q`` (-3.1, from ``lv_pred_trn_pc`` through the
slot PC increment), which would clear by registering ``lv_pred_trn_pc`` and the slot offsets.

``lv_btb`` was laid out twice and ended with router DRC violations (1,392 in the first attempt
with a 2 um macro halo, 537 in the second with a 10 um halo, a utilization of 35% and a density
of 0.55, set in ``syn/units/lv_btb.mk``). 524 of them lie at the pin edges of two
``fakeregfile_128x64`` macros of the indirect predictor. That macro has 212 pins on one edge, one
on every M4 track, so a pin edge needs about 30 um of free routing, and those two faced another
macro within 11 to 20 um. The extraction refused the layout for its shorts, so its best timing is
that of global routing (-28.4 at WC on the port-to-port L0 lookup path, +10.0 hold). Its routed
netlist was still proved equal to the RTL. A third attempt would give those macros a wider halo
on their pin side.

``lv_ftq`` (two attempts, 40% budget) and ``lv_align`` (two attempts) were routed without DRC
violations and met hold at both corners and setup at BC, but missed setup at WC. ``lv_ftq`` missed
at 1,131 endpoints, 638 of them output ports, and its worst register path starts at the input
port ``lv_r2_ftq_idx``. The first attempt of ``lv_align``, under the 40% budget with the
zero-latency port clock, missed by -347.3 at 457 endpoints, every one an output port (the
predecode redirect ``lv_pd_*_f2`` and the decode group ``lv_ib_*``). The second attempt, with the
derived budgets and the aligned port clock, is the row of the table. It misses by -68.1 (total
-493.9) on the port-to-port path from ``lv_ic_valid_f1`` to ``lv_al_take_f1``, the handshake
between the cache and the aligner, which the budgets leave too short for both units together. The first attempt of ``lv_ftq``, on the RTL before the flush masks and p2
target compares were built ahead of their selects, was stopped in global routing at -588.5.

The paths with the least setup slack at WC in each unit laid out with the derived budgets are
given below.

=============  ==============================  ==============================  ======
Unit           Start                           End                             Slack
=============  ==============================  ==============================  ======
``lv_ren``     ``u_r2.lv_payload_r2_q[1160]``  ``lv_r2_rvc[2]`` (port)         +51.3
``lv_icache``  ``lv_flush_mask[20]`` (port)    ``lv_tlb_kill_f1`` (port)       -251.6
``lv_bpd``     ``u_loop.lv_track_ent_q[1]``    ``lv_bpd_hist_p2[307]`` (port)  +76.3
``lv_dec``     ``lv_insn_de_q[64]``            ``lv_de_role[10]`` (port)       +172.8
``lv_align``   ``lv_ic_valid_f1`` (port)       ``lv_al_take_f1`` (port)        -68.1
=============  ==============================  ==============================  ======

Netlist checks
==============

Equivalence
-----------

``make pnr`` ends with the equivalence check of the routed netlist (``6_final.v``) against the
RTL of the unit, in mode ``replace`` with the registers free and the synthesis stages as hints.
Only a proof counts as a pass. The result of each unit is in the table of section 4.

Block netlist
-------------

The netlist of ``make synth`` (``build/syn/lv_fe_top/lv_fe_top.v``) was simulated with the
platform's RVT cell models without timing and with the team's own macro models. The netlist of
these runs is that of section 3, built from the current RTL. The results are given in the following table.

=====================  ================================================================  =======
Check                  Result                                                            Verdict
=====================  ================================================================  =======
``make gl-xreset``     Every handshake output of the block (``lv_axi_arvalid``,          Pass
                       ``lv_axi_rready``, ``lv_ptw_req_valid``, ``lv_dis_valid``,
                       ``lv_dis_slot_valid``, ``lv_rgn_valid``, ``lv_csr_req_ready``,
                       ``lv_csr_resp_valid``) was known in every cycle from the second
                       of 16 reset cycles to 200 cycles after reset, with the netlist
                       started from X and the inputs idle
``make gl-test``       ``isa_csr`` ran to its end in 6,490 cycles and retired 4,995      Pass
                       instructions, each compared with Spike without a difference
=====================  ================================================================  =======

The X-reset testbench (``dv/gl/lv_xreset_tb.sv``) fails when reset is never asserted: an earlier
netlist then reported 1,070 unknown handshake outputs. The gate-level test leaves out the bound
checkers and the observation modules that probe signals inside the units, because the flat
netlist no longer has them, so the transaction-level model is not run. The testbench ends a run
without the model only when it is built with ``LV_GATE_LEVEL`` defined, which ``make gl-test``
alone does, and the run then prints that the model was not run. Built from the RTL with the same
two testbench files and without the define, ``isa_csr`` fails at its end because the model is not
attached.

Not run
=======

The items below were not done on the current RTL.

* The five units marked (Z) in section 4 were not laid out again with the derived budgets and
  the aligned port clock.
* The late port times of ``make budgets`` leave out wires and the deeper levels of the buffer
  trees (section 2.3), so they are earlier than those of the placed block.
* ``lv_icache`` missed setup and BC hold in its one layout (section 4), and the RTL change for
  the late flush mask was not made, so no second attempt was run.
* The equivalence check of ``lv_bpd`` gave no answer within 45 minutes.
* ``make budgets`` wrote its tables, and then stopped on a script that had been edited while it
  ran. ``syn/budgets.tsv`` comes from those tables.
* ``lv_ftq``, ``lv_pred`` and ``lv_btb`` missed after two attempts each, under the 40% budget with
  the zero-latency port clock, and ``lv_align`` after two, the second with the derived budgets
  (section 4). ``lv_ftq``, ``lv_pred`` and ``lv_btb`` were not laid out again with the derived
  budgets.
