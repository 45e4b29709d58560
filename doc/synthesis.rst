=========
Synthesis
=========

.. sectnum::

Flow
====

The block is synthesized for one clock of 2.5 ns (400 MHz) at the slow corner of the asap7
platform of the open reference flow (OpenROAD-flow-scripts). The netlist uses the RVT cells of the
platform's SS NLDM libraries (0.63 V, 100 C) without the cells that the platform bars from use
(``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``). The SRAM macros placed by the RAM wrappers are black
boxes timed by their Liberty views. The platform has one typical-corner Liberty view for each
macro (218 ps clock to output, 50 ps setup), and that view is used unchanged at the slow corner.
Times are in picoseconds and areas in square microns, macros included.

Synthesis flattens the design and times it against an estimate of the layout, which adds wire
loads from the technology LEF, a clock tree and buffers at the ports. The worst setup slack in
this document is that estimate. High-fanout nets are left unbuffered in the netlist for placement
to repair, so a plain timing of the netlist reads more than 2 ns worse on them. That figure is
written beside the estimate as the slack before buffering and is not used to judge a run. Hold is
not timed before placement.

The make targets are listed below. The tool that runs them is named in ``tools/``.

=====================================  ==============================================================
Command                                Result
=====================================  ==============================================================
``make synth``                         Whole block (``lv_fe_top``), reports in ``build/syn/lv_fe_top``
``make synth-unit UNIT=<module>``      One unit, reports in ``build/syn/<module>``
``SYN_EFFORT=medium``                  Faster and weaker optimisation than the default (``high``)
``SYN_FOCUS='<pattern> ...'``          Also write ``focus.rpt``, the latest path into each named group
                                       of endpoints, timed before buffering
=====================================  ==============================================================

A unit is read from ``rtl/common`` and the folder named by its prefix (``lv_btb`` from
``rtl/btb``). Each run writes ``summary.txt`` with the worst setup slack, ``estimate.rpt`` with
the latest paths of each kind (input to register, register to register, register to output and
input to output), ``timing.rpt``, ``endpoints.rpt``, ``cells.rpt``, ``memories.rpt``, the netlist
and the log. A target fails when the worst setup slack is negative, after the reports are
written.

The open flow reads ``syn/config.mk``, which names the LEF and Liberty views of every macro shape
that the RAM wrappers can place (``syn/macros.mk``), the WC and BC corners and a 2 um macro halo.
Placement and routing have not been run with it.

Constraints
===========

``syn/lv_fe_top.sdc`` holds the constraints of the block, and every unit is synthesized with the
same file. Its values are given in the following table.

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
from the edge at the registers on both sides of an interface. On a unit the 40% budget holds for
every port unless the unit document gives another. Only the instruction cache document does. It
requires the ITLB answer and the aligner's capture to leave the cache 1.3 ns, so
``syn/units/lv_icache.sdc`` sets 500 on ``lv_tlb_resp_*`` and 700 on the f1 outputs to the
aligner.

Under the 40% rule a path that runs through a unit from an input to an output keeps 450 ps for
its logic, which is less than most such paths get in the block. A failing path of this kind is
therefore judged in the run of the whole block, where the neighbouring units give the real
arrival and required times. The design has no false paths and no multicycle paths.

Unit results
============

Each unit was synthesized alone at high effort by ``make synth-unit UNIT=<module>``. The table
gives the worst setup slack and the path that sets it. These runs were made before the latest changes to the
cache (fill-buffer forwarding), the FTQ (training filter and prefetch bound) and the ITLB, and
have not been repeated. The direction predictor and aligner rows are for their current RTL, and
the block results below are for the current RTL.

==========  =======  =========  ======  =======  =======================================================
Unit        Cells    Registers  Macros  Area     Worst slack and path
==========  =======  =========  ======  =======  =======================================================
lv_ftq      96,524   18,338     37      21,308   -309.2, ``lv_bpd_taken_p2`` to ``lv_flush_mask``
lv_bpd      176,048  24,870     66      52,044   +1.3, ``lv_hist_fix_valid`` to the folded histories
lv_btb      81,484   14,989     56      31,115   -85.5, ``lv_bp_pc_p0`` to ``lv_l0_target_p0``
lv_icache   235,671  61,241     32      83,101   +4.5, ``lv_tlb_resp_ppn_f1`` to ``lv_ic_data_f1``
lv_itlb     31,223   6,909      0       4,462    +2.1, ``lv_tlb_req_valid_f0`` to the response register
lv_align    99,228   9,754      0       13,662   -43.1, f2 block register to ``lv_pd_target_f2``
lv_dec      7,277    1,684      0       1,142    +18.2, decode register to ``lv_de_ckpt_valid``
lv_ren      82,500   12,773     12      13,366   +0.5, integer free-list head to ``lv_de_ready``
==========  =======  =========  ======  =======  =======================================================

The macros are these. The target buffers use 48 ``fakeram7_256x32`` and 8 ``fakeregfile_128x64``,
the instruction cache 32 ``fakeram7_64x256``, the FTQ 27 ``fakeregfile_64x64`` and
10 ``fakeregfile_32x46``, the direction predictor 2 ``fakeram7_2048x39`` and 64
``fakeram7_256x32``, and
rename 12 ``fakeregfile_32x46``. The instruction-cache tags are 16 arrays of 2,816 bits, which the
wrapper keeps in flops, and they hold most of the cache's 61,241 registers.

The failing paths that the unit runs report at high effort are listed below. None of them fails
in the run of the whole block.

==========  ====================================================  =======  ================================
Unit        Path                                                  Slack    Logic
==========  ====================================================  =======  ================================
lv_ftq      ``lv_bpd_taken_p2`` and ``lv_btb_slot_p1`` to         -309.2   Override decision and squash
            ``lv_flush_mask``                                              mask of 48 entries
lv_ftq      ``lv_ret_tq_idx`` to ``u_tq.lv_end_target_q``         -144.0   Retirement index decode and
                                                                           training-queue write
lv_ftq      ``u_pred.lv_idx_p2`` to ``lv_hist_path_tgt_p2``       -137.5   p2 entry read and path-history
                                                                           target select
lv_ftq      ``lv_res_valid`` to the training-queue read enable    -136.6   Resolution decode
lv_ftq      ``lv_head_q`` to ``lv_pf_q``                          -124.7   Prefetch pointer with distance
                                                                           compares, entry read, line add
lv_btb      ``lv_bp_pc_p0`` to ``lv_l0_target_p0``                -85.5    L0 compare of 16 entries and
                                                                           target select, part of the
                                                                           p0 next-PC loop
lv_align    ``lv_data_f2`` to ``lv_pd_target_f2``                 -43.1    Predecode, instruction starts,
                                                                           slot check and first-problem
                                                                           select of the f2 block
==========  ====================================================  =======  ================================

Critical table, throttle and control registers
==============================================

``lv_crit`` (with ``CRIT_N`` at 128), ``lv_thr``, ``lv_csr`` and ``lv_csr_evt`` were synthesized
alone at high effort by ``make synth-unit UNIT=<module>`` on the RTL of this branch. They are not
yet part of a ``make synth`` run of the whole block. The results are given in the following table.

==========  =====  =========  ======  =======  =========================================================
Unit        Cells  Registers  Macros  Area     Worst slack and path
==========  =====  =========  ======  =======  =========================================================
lv_crit     9,767  2,586      0       1,645.5  +105.0, ``lv_ctl_crit_win`` through the window compare to
                                               the miss counters
lv_thr      2,069  392        0       307.9    +790.3, ``lv_ctl_thr_period`` through the period
                                               compare to ``lv_thr_pairs_q``
lv_csr      8,232  1,898      0       1,369.7  +315.8, ``lv_csr_addr_q`` through the counter select and
                                               the carry add to ``lv_csr_resp_rdata``
lv_csr_evt  664    53         0       80.7     +2.9, ``lv_dis_ready`` to ``lv_evt_dispatch``
==========  =====  =========  ======  =======  =========================================================

The table of ``lv_crit`` is kept in flops because its miss counters are cleared together, and it
holds most of the unit's registers. Its table stage reads one entry through a 128-to-one
multiplexer from flops.

The first run of ``lv_thr`` met timing by only +9.0 ps on the path from ``lv_ctl_thr_shift``
through the variable shift of the saved off-epoch count and the subtraction to the verdict
register. The shifted margin is now registered every cycle, which gave the figure above.

The path of ``lv_csr_evt`` runs from an input port to an output port and so carries both port
budgets of 1,000 ps. In ``lv_fe_top`` its outputs end at the event registers of ``lv_csr`` and
only the input budget applies.

``make synth`` on this RTL, with the three units placed in ``lv_fe_top``, gave a worst setup
slack of +9.2 ps by the estimate, 697,020 cells and an area of 181,537.5. The inputs of
``lv_crit`` and ``lv_thr`` from the FTQ, the learner and the predication table are tied to zero in
this build, so synthesis removes most of their logic, and the figure says little about them. It
must be taken again once those units drive the inputs.
Predication table
=================

``make synth-unit UNIT=lv_pred`` synthesizes the predication table and its region steering at high
effort. The results are given below for the current RTL, with the divergence clear, the
diverged-block marks and the two timing changes of the region module described after the tables.

=============================  ====================================================
Figure                         Value
=============================  ====================================================
Worst setup slack              -496.2, ``lv_blk_slot_p2`` to ``lv_pred_jcand_p2``
Worst register-to-register     +58.3, ``u_table.lv_tab_valid_q`` to ``u_table.lv_tab_conf_q``
slack
Slack before buffering         -518.7
Cells                          66,068
Registers                      10,426
Macros                         0
Area                           10,149.0
=============================  ====================================================

Every failing path starts at a port, where the 40% budget applies. The latest path of each kind
is listed in the following table.

==================================================  =======  ===========================================
Path                                                Slack    Logic
==================================================  =======  ===========================================
``lv_blk_slot_p2`` to ``lv_pred_jcand_p2``          -496.2   Slot compare of 32 entries, guard select,
(input to output)                                            reconvergence read and compare for a type 2
                                                             guard in slot 0
``lv_pred_trn_pc`` to ``u_table.lv_trn_spc_q``      -379.7   Slot PC of a trained block
(input to register)
``u_table.lv_tab_valid_q`` to                       +58.3    Training event check and counter write
``u_table.lv_tab_conf_q`` (register to register)
==================================================  =======  ===========================================

Two register-to-register paths of the region module failed the cycle before. The predecode
replay (``u_rgn.lv_pd_idx_q`` to ``u_rgn.lv_a_rgn_q``) gave -187.2. It read one of 48 FTQ entries,
added the count and compared it with the limit before the learner-write check and the entry
write. The limit is now compared as the room left after the redirect's end, which is computed
from registers while the entry is read. The reload of the other-path start (``u_rgn.lv_glen_q``
to ``u_rgn.lv_ostart_q``) gave -117.1, because synthesis built the fall-through increment as one
carry chain over the whole PC. The two halves are now incremented apart. Both changes keep the
function. The netlists of the region module before and after each change were proved equivalent
with registers left free after four cycles from power-up. The replay now meets the cycle by
+71.1 before buffering.

The divergence logic and the replay were timed with ``SYN_FOCUS``, which names groups of endpoints
for ``focus.rpt``. That report times the netlist before buffering, which reads worse than the
estimate. The latest path into each group is given below.

==================================================  =======  ===========================================
Endpoint                                            Slack    Logic
==================================================  =======  ===========================================
``u_table.lv_div_q``                                +1580.4  Guard-PC search, 32 compares of 63 bits
                                                             from ``u_table.lv_div_pc_q``
``u_table.lv_div_pc_q``                             +847.3   Resolution-slot select and the 16-to-1
                                                             checkpoint PC read, from ``lv_res_ckpt``
``lv_div_tq_q``                                     +589.1   Resolution-slot select, checkpoint flag
                                                             read and the mark decode of 64 entries,
                                                             from ``lv_bred_valid``
``u_table.lv_trn_div_q``                            +1078.6  Read of the mark below ``lv_tq_head``
``u_rgn.lv_a_rgn_q``                                +71.1    Predecode replay from ``u_rgn.lv_pd_idx_q``
``u_rgn.lv_ostart_q``                               -281.7   Guard select and region open in p2, from
                                                             ``lv_blk_slot_p2`` (40% input budget)
==================================================  =======  ===========================================

The command was the one below.

::

    SYN_FOCUS='u_table.lv_div_q* u_table.lv_div_pc_q* lv_div_tq_q* u_table.lv_trn_div_q*
               u_rgn.lv_a_rgn_q* u_rgn.lv_ostart_q*' make synth-unit UNIT=lv_pred

Before buffering, the 200 worst endpoints are the f1 region outputs (from ``lv_al_idx_f1``,
an FTQ-entry field read followed by a table read) and the jumper outputs.

In the block these inputs leave registers of the FTQ and the cache (the p2 slots, the PC register,
the training output register and the f1 index), and the f1 outputs end in the aligner's f2
registers. The steering outputs feed the p2 target select of the FTQ, so the first path is part of
the p2 override into the PC register and is judged in the run of the whole block.

A run of ``make synth`` with this lv_pred, made before the latest change to the aligner's buffer
write, gave a worst setup slack of +4.2 for the whole block, on the aligner's f2 path. In the shipped build the learner write, the throttle's allow bits and the control
fields of lv_pred are tied off, so that run keeps no table entry and removes the steering logic. It
does not time the predication paths.

A variant of the same run with those inputs and the unused predication outputs brought out to
ports, which is not kept in the repository, gave -2.1. The worst paths were the de read port from
port to port (-2.1, a 40% budget on both sides) and the f2 block register to the region fields
that the aligner captures when it takes a block (``u_align.u_rgn.lv_reconv_q``, -0.5). The second
path is the aligner's take, which enables about 260 more flops with predication. Those flops no
longer load on the take (section 6).

In these runs synthesis built a long increment as a carry chain, also where the RTL wrote a
prefix form. The increments of lv_pred are therefore written with a carry for each byte, and the
priority searches over the 32 entries in groups of eight.

Block results
=============

The shipped RTL gave the figures in the following table in ``make synth``. A run made just before
the last changes to lv_pred (the divergence marks, the predecode replay limit and the split
fall-through increment) and to the aligner (the guard flag dropped where predecode finds no
conditional branch) is given beside it.

=============================  ==============  ==============
Figure                         Before          Shipped
=============================  ==============  ==============
Worst setup slack              +19.2           +0.1
Slack before buffering         -2,454.7        -2,648.6
Cells                          938,701         939,848
Registers                      168,485         168,481
Area                           239,267.5       239,495.9
=============================  ==============  ==============

The paths with the least slack in the shipped RTL are given in the following table. Both port
paths start at the 40% input budget, which the back end's real timing may improve or worsen.

==============================================  ====================================================  =======
Start                                           End                                                   Slack
==============================================  ====================================================  =======
``lv_ret_valid`` (port)                         ``u_btb.u_ras.lv_spec_q``                             +0.1
``lv_bred_valid`` (port)                        ``u_bpd.u_hist.lv_spec_fold_q``                       +1.8
``u_align.lv_data_f2`` (f2 block register)      ``u_ftq.u_fix.lv_fix_bits_q``                         +5.6
==============================================  ====================================================  =======

The worst path of the run before was ``lv_bred_valid`` into the folded histories, at +19.2. Its
RTL did not change between the two runs, which confirms that the estimate does not resolve
differences of about 20 ps. The target of 125 ps (5% of the cycle) on every path is not met.

Aligner restructuring
---------------------

``make synth`` was run twice on the RTL with every predication unit joined and its inputs driven,
once before and once after the two aligner changes described below. The figures are given in the
following table.

=============================  ==============  ==============
Figure                         Before          After
=============================  ==============  ==============
Worst setup slack              +4.2            +0.3
Slack before buffering         -2,759.7        -2,537.3
Cells                          946,968         929,131
Registers                      168,358         168,362
Area                           239,949.3       238,822.7
=============================  ==============  ==============

The paths with the least slack after the changes are given in the following table.

==============================================  ====================================================  =======
Start                                           End                                                   Slack
==============================================  ====================================================  =======
``u_align.lv_data_f2`` (f2 block register)      ``u_ftq.u_ptr.lv_pf_q``                               +0.3
``u_align.lv_data_f2`` (f2 block register)      ``u_ftq.u_ptr.lv_fetch_q``                            +1.0
``lv_bred_valid`` (port)                        ``u_bpd.u_hist.lv_spec_fold_q``                       +1.0
``u_conv.lv_cand_pc_q``                         ``u_conv.lv_conv_wr_reconv``                          +5.2
``u_ftq.u_tq.lv_cq_rd_q``                       ``u_bpd.g_tage[5].g_used.u_tage.u_useful`` read       +6.1
                                                register
``lv_ret_valid`` (port)                         ``u_btb.u_ras.lv_spec_q``                             +7.0
==============================================  ====================================================  =======

Before the changes the paths with the least slack were the training-queue read of the FTQ into
the useful-bit read register of a tagged component (+4.2), ``lv_ret_cfi`` into
``u_bpd.u_hist.lv_spec_ghr_q`` (+12.7), the aligner's buffer write (+17.7) and ``lv_bred_valid``
into the ITLB's response register (+18.9).

The worst path is now the predecode redirect of the f2 block into the fetch and prefetch pointers
of the FTQ, through predecode, the predecode check and the partial flush, which recomputes both
pointers from the redirect's FTQ index. In the run before the changes it kept more than +21.5, the
fourth register path listed. Paths whose RTL did not change moved by as much between the two runs
(``lv_bred_valid`` into the folded histories, from +23.0 to +1.0), so the estimate does not resolve
differences of that size. Whether the zeroed redirect fields (below) add to the path was not
determined. The target of 125 ps (5% of the cycle) on every path is not met.

The changes are these.

* The f2 payload (bytes, block information and region fields, about 640 flops) is loaded whenever
  ``lv_ic_ready_f1`` is high. Before, it was loaded on ``lv_al_take_f1``, which depends on the
  squash of the f1 block by the redirect of the f2 block, so the late squash steered every enable.
  Only the f2 valid bit, the FTQ index and the join flag still wait for the take.
* A jump is adopted as the jumper by position. Every position compares its own encoded target
  with the reconvergence PC during predecode, and the redirect cause selects the result. Before,
  the 64-bit compare followed the redirect target, and the buffer write and ``lv_pd_target_f2``
  waited for it.

In the run before the changes the region path of the earlier run (``u_align.u_rgn.lv_reconv_q``)
was no longer among the paths listed, and the buffer write was the aligner's worst path at +17.7.
``make synth-unit UNIT=lv_align`` gave the figures of the following table for the two versions.

============================================================  ==========  ==========
Path                                                          Before      After
============================================================  ==========  ==========
Worst, ``lv_data_f2`` to ``lv_pd_target_f2`` (port)           -395.0      -43.1
Register to register, ``lv_data_f2`` to ``u_ib.lv_mem_ib``    -332.0      +7.7
``lv_flush_all`` to ``lv_al_take_f1`` (port to port)          -65.7       Not listed
============================================================  ==========  ==========

While f2 is not live the redirect fields are now zero, and they were stale before, because the
payload may then hold a block that was never taken. The new ``lv_align_f2`` and ``lv_align_rgn``
were proved equal to the versions before the changes by a SAT proof in Yosys over two cycles,
with a live f2 block and a held straddler that belongs to another FTQ entry. Jumper adoption is
also exercised at the top level, where the ``CP30`` cover point counts it.

Retirement register stage
-------------------------

``make synth`` was run once more after the retirement inputs of the committed return stack and
history were registered, the repair select of the speculative return stack and of the folded
copies was moved to the register, and the rename and cache modules were split. The figures are
given in the following table beside those of the shipped RTL.

=============================  ==============  ==============
Figure                         Shipped         After
=============================  ==============  ==============
Worst setup slack              +0.1            +12.5
Slack before buffering         -2,648.6        -2,273.5
Cells                          939,848         936,906
Registers                      168,481         168,978
Area                           239,495.9       239,571.0
=============================  ==============  ==============

The paths with the least slack after the changes are given in the following table.

==============================================  ====================================================  =======
Start                                           End                                                   Slack
==============================================  ====================================================  =======
``u_ren.u_map.u_ckpt`` RAM read flag            ``u_bpd.u_hist.lv_spec_fold_q``                       +12.5
``u_align.lv_data_f2`` (f2 block register)      ``u_ftq.u_entry.lv_slot_q``                           +13.2
``lv_bred_valid`` (port)                        ``u_ftq.u_tq.lv_s1_cond_q``                           +43.1
``lv_bred_valid`` (port)                        ``u_itlb.lv_resp_ppn_q``                              +45.0
==============================================  ====================================================  =======

No port path reaches the return stacks or the histories among the paths listed, and the
committed copies now start from registers. The worst path is the repair of the folded copies,
which reads the bits that leave each window at the checkpoint's pointer from the 2,048-bit
buffer. Its start is reported as the read flag of the rename checkpoint store, which is probably
merged with the equal read flag of the FTQ's snapshot store (not checked). The target of 125 ps
on every path is still not met.

Earlier runs
------------

An earlier ``make synth`` gave the results in the table below for ``lv_fe_top``, with the tagged
direction predictor and the restructured f2 path, before the predication units were joined.

=============================  ====================================================
Figure                         Value
=============================  ====================================================
Worst setup slack              +6.1
Slack before buffering         -2,281.7
Cells                          808,845
Area                           220,351.5
=============================  ====================================================

The paths with the least slack are given in the following table.

==============================================  ==================================  =======
Start                                           End                                 Slack
==============================================  ==================================  =======
``lv_ret_taken`` (port)                         ``u_bpd.u_hist.lv_spec_ghr_q``      +6.1
``u_align.lv_data_f2`` (f2 block register)      ``u_ftq.u_fix.lv_fix_addr_q``       +6.5
``u_align.lv_data_f2`` (f2 block register)      ``u_icache.u_tag.lv_plru_q``        +7.7
``lv_bred_valid`` (port)                        ``u_bpd.u_hist.lv_spec_fold_q``     +8.4
``lv_ret_br_slot`` (port)                       ``u_bpd.u_hist.lv_spec_ghr_q``      +11.1
``u_align.lv_data_f2`` (f2 block register)      ``u_ftq.u_fix.lv_fix_addr_q``       +12.3
==============================================  ==================================  =======

The f2 paths now end in the predecode redirect: the return address that the FTQ keeps for the
repair, and the cache's replacement state behind the flush of younger fetches. The buffer write
is no longer among the paths listed, so it keeps more than +12.3. The target of 125 ps (5% of the
cycle) on every path is not met.

Four runs led to these figures. The run that gave the earlier figures of this section had the
buffer write as the worst path at +1.3. A run just before the restructure, after the FTQ and
rename splits, gave +14.9 (``lv_bred_valid`` into the folded histories) with the buffer write at
+38.0. The first restructure (grouped starts, ORed vectors and report fields) gave +8.7, with the
buffer write again the worst path, so on its own it did not shorten that path in the estimate.
The second (buffer ranks and bank selects from the cut vector), run with the tagged predictor
merged, gave the figures above.
The path through the override of a p2 block into the squash mask is not among the paths listed,
because ``lv_bpd_taken_p2`` still leaves a register in the tagged predictor.

The remaining length of the predecode redirect is predecode itself (RVC expansion, type and
offset of every position), the target compare of the slot check and the first-problem select,
about 2.2 ns of logic. In the earlier run of the unchanged design a plain timing of the netlist
before buffering gave the predecode redirect into the PC register -269 ps, against +248 ps for
the p0 loop from the PC register through the L0 BTB back to itself. That figure was not taken
again, and the predecode redirect is the first path to check after placement.

With every predication unit joined, first run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run again once lv_pred, region marking, the learner, the critical table, the
throttle and the control registers were joined in ``lv_fe_top`` with their inputs driven, on the
RTL of commit e1290a3. Later changes (the refetch of blocks already in fetch, the fixes of lv_pred,
lv_crit and region marking) were not synthesized. The table gives the results.

=============================  ====================================================
Figure                         Value
=============================  ====================================================
Worst setup slack              +0.9
Slack before buffering         -2,571.2
Cells                          949,942
Registers                      168,298
Area                           240,482.9
=============================  ====================================================

The worst path runs from the f2 block register through predecode into the region fields that the
aligner captures for the next block (``u_align.u_rgn.lv_reconv_q``).

Region marking and learner
==========================

Decode with region marking (``lv_dec``, which holds ``lv_dec_rgn`` and ``lv_dec_tag``) and the
convergence learner (``lv_conv``) were synthesized alone by ``make synth-unit UNIT=lv_dec`` and
``make synth-unit UNIT=lv_conv`` at high effort. The table gives the results.

==========  =======  =========  ======  =======  =======================================================
Unit        Cells    Registers  Macros  Area     Worst slack and path
==========  =======  =========  ======  =======  =======================================================
lv_dec      16,126   2,577      0       2,413.9  +7.0, ``lv_ib_insn`` to ``lv_pred_rd_entry_ib``
lv_conv     8,263    1,437      0       1,245.0  +6.2, ``lv_cand_pc_q`` to ``lv_target_q``
==========  =======  =========  ======  =======  =======================================================

The slowest path of ``lv_dec`` selects the guard's entry from the instruction words on the ib port
for the descriptor read. It runs from port to port under the 40% budget on both sides and is
judged in the run of the whole block, where it continues through the table read of ``lv_pred``
into the descriptor registers. The slowest path between registers (+13.4) runs from the decode
register through the slot decoders, the jumper target adders and the 64-bit jumper and
reconvergence compares into the checkpoint recorded for a diverged hold. Every path from a
register to an output meets the 40% output budget with at least +8.3 (``lv_evt_rgn_open``), the
marking outputs to rename (``lv_de_role``, ``lv_de_gtag`` and ``lv_de_path``) included, because
the reconvergence compares run in parallel against the open region and the new descriptor and
both body limits are decided from registered room counts. In ``lv_conv`` the
slowest path is the first instance of a candidate, whose slot is picked by a 64-bit PC compare
before its target is added. The learner's slack before buffering is -55.7 on the fan-out of the
candidate PC, a high-fanout net left for placement to buffer. The whole block was not synthesized
again with these units.
Direction predictor
===================

``make synth-unit UNIT=lv_bpd`` was run on the predictor with eight tagged components and the
loop predictor, at high effort. Its results are given in the following table.

=============================  ====================================================
Figure                         Value
=============================  ====================================================
Worst setup slack              +1.3
Slack before buffering         -291.5
Cells                          176,048
Registers                      24,870
Area                           52,044.0, of which 28,722.8 in macros
Macros                         2 ``fakeram7_2048x39`` (bimodal table), 64
                               ``fakeram7_256x32`` (16 entry RAMs of 1,024 x 15)
=============================  ====================================================

The useful-bit RAMs (1,024 x 2 for each component) are below the wrapper's macro threshold and
are built from flops, 16,384 registers in all. The two history buffers hold another 4,096.

The paths with the least slack are listed below.

========================================  ========================================  =======
Start                                     End                                       Slack
========================================  ========================================  =======
``lv_hist_fix_valid`` (port)              ``u_hist.lv_spec_fold_q``                 +1.3
``u_hist.lv_spec_ptr_q``                  ``u_hist.lv_spec_fold_q``                 +18.9
``u_hist.lv_spec_ptr_q``                  ``lv_bpd_hist_p2``                        +445.9
``u_loop.lv_hit_p2``                      ``lv_bpd_hist_p2``                        +699.1
========================================  ========================================  =======

The first is the repair of the folded copies, which reads the bits that leave each window from
the 2,048-bit buffer at the restored pointer. It starts at a port with the 40% input budget, while
in the block ``lv_hist_fix_valid`` leaves a register of the FTQ. The second is the full fold of
the history in the cycle after a committed restore. Before buffering, the worst path is the read
of the useful-bit flop arrays behind the p0 address select, from ``lv_bp_valid_p0`` (-291.5).

``lv_bpd_taken_p2`` and ``lv_bpd_meta_p2`` leave from registers.

Not run
=======

Placement, routing, the fast corner and hold timing were not run.
