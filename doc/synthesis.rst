=========================
Synthesis and Layout
=========================

.. sectnum::

Flow
====

The block is built for one clock of 2.5 ns (400 MHz) on the asap7 platform of the open reference
flow (OpenROAD-flow-scripts). Synthesis maps the RTL onto the RVT cells of the platform's SS NLDM
libraries (0.63 V, 100 C) without the cells that the platform bars from use (``*x1p*``,
``*xp*``, ``SDF*`` and ``ICG*``). The SRAM macros placed by the RAM wrappers are black boxes
timed by their Liberty views. Times are in picoseconds and areas in square microns, macros
included.

The whole block, about 950,000 cells, is synthesized and timed by ``make synth``. It is too large
to lay out whole, so every unit is synthesized again on its own and laid out by the open flow
under the router, with its port delays taken from the timing of the whole block. The tools that
run each step are named in ``tools/README.rst``.

The make targets are listed below. None of them runs in CI.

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

The block run keeps each unit as a module in place, built with the times of the whole block,
so that the times at its ports can be read from the netlist. ``make budgets`` times that netlist
without wires after buffering its high-fanout nets, at the SS corner for the latest times and at
the FF corner for the earliest, and writes the delay of every unit port into
``syn/budgets.tsv``.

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

Each row of ``syn/budgets.tsv`` gives the maximum and minimum delay of one port, over its bits.
An input takes its latest arrival in the block at the SS corner as the maximum delay and its
earliest arrival at the FF corner as the minimum. An output takes the time left after its setup
required time in the block, 2,450 less that time, as the maximum, and 20 less its hold required
time as the minimum. In the layout the virtual clock follows the clock tree of the unit, because
its neighbours in the block have trees of the same depth.

Synthesis does not time ``rst_n``, because the reset tree is buffered only by placement.

Block results
=============

``make synth`` on the current RTL, with every unit kept in place, gave the figures in the
following table. The run took 17.5 minutes on eight threads (882 s of CPU time) and at most
6.4 GB of memory, on a machine that other jobs shared.

=============================  ====================================================
Figure                         Value
=============================  ====================================================
Worst setup slack              +10.3
Slack before buffering         -2,338.0
Cells                          937,027
Registers                      169,501
Area                           239,843.5
=============================  ====================================================

The slack before buffering is set by high-fanout nets, such as the copy-queue read pointer that
selects the BTB training set, which synthesis leaves for placement to buffer. The target of 125 ps
(5% of the cycle) on every path is not met. The paths into registers with the least slack are
given in the following table.

==================================================  ===================================================  =======
Start                                               End                                                  Slack
==================================================  ===================================================  =======
``u_bpd/u_hist.lv_spec_ptr_q``                      ``u_bpd/u_hist.lv_spec_fold_q``                      +10.3
``u_dec/lv_insn_de_q``                              ``u_dec/lv_shadow_ckpt_q``                           +25.2
``lv_bred_valid`` (port, 40% input budget)          ``u_bpd/u_loop.lv_loop_spec_q``                      +25.4
``lv_bred_valid`` (port, 40% input budget)          ``u_pred/u_rgn.lv_gpc_q``                            +28.9
``lv_bred_valid`` (port, 40% input budget)          ``u_ftq/u_tq.u_cq.lv_cq_ptr_q``                      +43.2
==================================================  ===================================================  =======

The worst path runs from the checkpoint pointer of the speculative history through the repair
read of the bits that leave the window into a folded copy. The paths from the f2 block register
(``u_align/lv_data_f2``) into the FTQ rest-fetch address and repair register and from
``lv_bred_valid`` into ``u_itlb/lv_resp_ppn_q`` are not among the four paths of their kind with
the least slack, so each keeps at least +25.6 (register to register) or +43.2 (port to
register). The rest-fetch address is held in two registers loaded without the partial flush, the
return address of a predecode repair is added after the repair register, and the flush masks and
p2 target compares are built ahead of their late selects (lv_ftq Fetch Target Queue Datasheet, sections Fetch
and prefetch and Repair).

The retirement inputs of the committed return stack and history are registered, and the repair
select of the speculative return stack and of the folded copies is made at the register, so no
port path into those copies is among the worst paths.

Unit layouts
============

Each unit was laid out at full size by ``make pnr UNIT=<module>`` on two cores, on the RTL of
the current block. ``lv_btb`` takes its own floorplan settings from ``syn/units/lv_btb.mk``
(macro halo of 10 um, core utilization 35%, placement density 0.55), and the other units those
of ``syn/config.mk``. The port delays
were the 40% budget of the block on every data port (1000 and 50), because the table of derived
delays was not ready when the layouts ran (section 6). The results are given in the following
table. Cells are those of the unit synthesis and of the layout (taps and fillers left out, hold
and repair buffers counted), and setup and hold are given as worst slack and total negative
slack.

==============  =======  =======  ======  =====  ===================  =========  =============  =========  ===========
Unit            Cells    Layout   Routed  DRC    WC setup             WC hold    BC setup       BC hold    Equivalence
==============  =======  =======  ======  =====  ===================  =========  =============  =========  ===========
``lv_itlb``     31,206   35,868   Yes     0      +361.9 / 0           +59.0 / 0  +939.7 / 0     +16.4 / 0  Proved
``lv_crit``     9,513    11,219   Yes     0      +669.1 / 0           +60.3 / 0  +1089.0 / 0    +15.2 / 0  Proved
``lv_conv``     8,228    14,588   Yes     0      +232.6 / 0           +45.9 / 0  +1131.1 / 0    +18.5 / 0  Proved
``lv_thr``      2,069    2,286    Yes     0      +993.9 / 0           +27.4 / 0  +1236.3 / 0    +19.7 / 0  Proved
``lv_csr``      8,232    9,850    Yes     0      +718.8 / 0           +64.5 / 0  +1290.1 / 0    +19.7 / 0  Proved
``lv_csr_evt``  664      796      Yes     0      +130.9 / 0           +24.6 / 0  +295.9 / 0     +22.7 / 0  Proved
``lv_dec``      16,126   30,338   Yes     0      +53.6 / 0            +30.3 / 0  +260.5 / 0     +17.7 / 0  Proved
``lv_pred``     73,203   95,810   Yes     0      -292.5 / -107,021.9  +45.5 / 0  +62.1 / 0      +9.7 / 0   Proved
``lv_btb``      75,284   -        No      537    -                    -          -              -          Proved
``lv_align``    113,566  142,185  Yes     0      -347.3 / -57,898.9   +53.7 / 0  +158.1 / 0     +13.7 / 0  Proved
``lv_ftq``      103,462  177,280  Yes     0      -315.4 / -103,572.0  +13.4 / 0  +77.1 / 0      +9.2 / 0   Proved
==============  =======  =======  ======  =====  ===================  =========  =============  =========  ===========

The path with the least setup slack at WC in each unit is given below.

==============  ===================================  ====================================================  ======
Unit            Start                                End                                                   Slack
==============  ===================================  ====================================================  ======
``lv_itlb``     ``lv_tlb_req_valid_f0``              ``lv_resp_flt_q[1]$_DFFE_PN0P_``                      +361.9
``lv_crit``     ``lv_ctl_crit_win[0]``               ``lv_crit_miss_q[218]$_DFFE_PN0P_``                   +669.1
``lv_conv``     ``lv_in_target_q[257]$_DFFE_PN0P_``  ``lv_conv_wr_size[0]$_DFFE_PN0P_``                    +232.6
``lv_thr``      ``lv_ctl_thr_period[1]``             ``lv_thr_pairs_q[13]$_DFFE_PN0P_``                    +993.9
``lv_csr``      ``lv_csr_addr_q[1]$_DFF_PN0_``       ``lv_csr_resp_rdata[63]$_DFF_PN0_``                   +718.8
``lv_csr_evt``  ``lv_dis_slot_valid[0]``             ``lv_evt_dispatch[1]``                                +130.9
``lv_dec``      ``lv_ib_flt[6]``                     ``lv_pred_rd_entry_ib[2]``                            +53.6
``lv_pred``     ``lv_al_idx_f1[4]``                  ``lv_rgn_gpc_f1[44]``                                 -292.5
``lv_align``    ``lv_data_f2[205]$_DFFE_PP_``        ``lv_pd_target_f2[58]``                               -347.3
``lv_ftq``      ``lv_r2_ftq_idx[27]``                ``u_core.u_store.u_fix.lv_sn_fields_q[455]$_DFF_P_``  -315.4
==============  ===================================  ====================================================  ======

Every unit but ``lv_pred``, ``lv_btb``, ``lv_align`` and ``lv_ftq`` was routed without DRC
violations and met setup and hold at WC and BC under the 40% budget. ``lv_pred`` and ``lv_btb``
were laid out twice on the current RTL and missed, and their best figures are in the table.
``lv_ftq`` (two attempts) and ``lv_align`` (one attempt) routed cleanly and were proved equal to
their RTL, but miss setup at WC. Every failing end of ``lv_align`` is an output port
(``lv_pd_*_f2``, ``lv_ib_*``), and the worst path of ``lv_ftq`` starts at an input port.

``lv_pred`` was routed without DRC violations, met hold at both corners and setup at BC, and its
routed netlist was proved equal to the RTL in 81 seconds. It missed setup at WC on 497
endpoints. All but one are outputs reached from input ports, mainly ``lv_al_idx_f1`` into the
region PCs of the aligner and ``lv_blk_slot_p2`` into the p2 steering outputs, each a
port-to-port path that carries both 40% budgets and so has 450 ps for the table reads of the
unit. In the block both ends of these paths are registers (the f1 index of ``lv_icache``, the f2
registers of ``lv_align_rgn``, the p2 registers and PC register of ``lv_ftq``), and the block
estimate of section 3 meets them. They are to be judged again under the derived delays. The one
register endpoint is ``u_table.lv_trn_spc_q`` (-3.1, from ``lv_pred_trn_pc`` through the slot PC
increment), which would clear by registering ``lv_pred_trn_pc`` and the slot offsets and forming
the slot PCs after the register. The first attempt, before the incrementers became
parallel-prefix, left -288.8 on the same ports and eleven register endpoints down to -45.3.

``lv_btb`` ended the second attempt with 537 router DRC violations (1,392 in the first), 469 of them
on M4, and the final extraction refused the layout for its shorts, so no signed-off timing exists.
Its routed netlist was proved equal to the RTL all the same. The first attempt had a macro halo of 2
um, and its violations lay in columns along the macro edges. With the 10 um halo the main BTB macros
route cleanly, and the violations sit at the pin edges of the ``fakeregfile_128x64`` macros of the
indirect predictor, 524 of them at two macros (x = 234.6 and 274.1 um). That macro has 212 pins on
one edge, one on every M4 track, between M4 power strips. Each pin wire leaves on its M4 track and
needs an M5 track to turn, so a pin edge needs about 30 um of free routing in front of it, and those
two faced another macro's pins or body within 11 to 20 um. A third attempt would give the indirect
predictor's macros a wider placement halo on their pin side than the other macros, or spread them at
a lower utilization. The best timing figure is that of global routing: -28.4 setup slack at WC
(total -2,120.3, on the port-to-port path from ``lv_bp_pc_p0`` through the L0 lookup to
``lv_l0_target_p0``) and +10.0 hold slack.

In both layouts the flow's setting that lets the virtual clock of the port delays follow the clock
tree did not take effect: the router warned that ``clk_io`` has no latency while the tree reaches
the registers at about 225 ps, and the clock tree step inserted 8,333 hold buffers in ``lv_pred``
and 21,718 in ``lv_btb``, some of them for input paths alone. A register path that shares its last
gates with such an input then carries those buffers, as ``u_rgn.lv_open_q`` did in the first attempt
of ``lv_pred``.

``lv_align`` and ``lv_ftq`` were routed without DRC violations, met hold at WC and BC and setup
at BC, and their routed netlists were proved equal to the RTL, but both missed setup at WC under
the 40% budget. Every one of the 457 failing endpoints of ``lv_align`` is an output port, 80 of
them the predecode redirect (``lv_pd_*_f2``, from the f2 block register through the predecode
check) and 377 the decode group (``lv_ib_*``). No register of the unit misses. ``lv_ftq`` missed
at 1,131 endpoints, 638 of them output ports (for example ``lv_ras_cmt_addr``,
``lv_ras_addr_p2``, ``lv_fetch_pc_f0`` and ``lv_fbi_target_f1``) and 493 registers (entry
slots and targets, the PC register, the snapshot fields and the copy queue among them). The worst
register path starts at the input port ``lv_r2_ftq_idx``, and the report does not give the start
of the others. In the block these ports meet registers of the neighbouring units, and
``make synth`` meets 2.5 ns on every path with at least +10.3. ``lv_ftq`` was laid out twice. The first run, on the RTL
before the flush masks and p2 target compares were built ahead of their selects, was stopped in
global routing after its clock-tree repair had left -588.5 (total -138,714.0, 566 endpoints), and
its hold repair had reached the limit of 25,743 buffers. The second run gave the figures above.
``lv_align`` was laid out once, because the failing paths are port budgets that an RTL change
within the unit can not reach without adding a cycle to the predecode redirect.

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
these runs was built from the current RTL, with 950,193 cells and +8.0 worst setup slack by the
synthesis estimate. The results are given in the following table.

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
                       instructions, each compared with Spike without a difference,
                       in 78 seconds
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

* ``make budgets`` did not finish. Buffering the high-fanout nets of the 947,629-cell block
  netlist had not passed its first iteration after 52 minutes on a shared machine, and the run
  was stopped, so ``syn/budgets.tsv`` holds no rows yet and every unit took the 40% budget. A unit
  that meets timing under that budget may still miss under the delays of the block, and a port
  path that misses under it (``lv_pred``, ``lv_btb``, ``lv_align``, ``lv_ftq``) may meet there.
* ``lv_bpd``, ``lv_icache`` and ``lv_ren`` have not been laid out. ``lv_btb``, ``lv_pred`` and
  ``lv_ftq`` missed after two attempts each and ``lv_align`` after one (section 4), and no further
  attempt was run.
